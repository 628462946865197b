// =============================================================================
// yf_top.vlt : Verilator lint waivers of the yf_top build
// =============================================================================
`verilator_config

// Package constants are shared by every build, and no build uses all of them.
lint_off -rule UNUSEDPARAM -file "*/pkg/yf_pkg.sv"

// Each stage of the staircase issue pipeline reads only some fields of the
// issue record.
lint_off -rule UNUSEDSIGNAL -file "*/dec/yf_stc_win_*.sv" -match "*issue*"

// The port list of yf_top for the lint of the pair top is named after its
// module only in the build that uses it.
lint_off -rule DECLFILENAME -file "*/lint/yf_top_ports.sv"
