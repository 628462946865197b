// =============================================================================
// yf_top.vlt : Verilator lint waivers of the yf_top build
// =============================================================================
`verilator_config

// Package constants are shared by every build, and no build uses all of them.
lint_off -rule UNUSEDPARAM -file "*/pkg/yf_pkg.sv"

// The bank requests need only the events and history flags of the window
// control word, which every other part of the lane also reads.
lint_off -rule UNUSEDSIGNAL -file "*/dec/yf_brd_win_requests.sv" -match "*i_ctrl*"

// The staircase codeword outputs of the framer wait for the staircase window,
// which is not built yet.
lint_off -rule PINCONNECTEMPTY -file "*/top/yf_top.sv" -match "*o_words_*"
