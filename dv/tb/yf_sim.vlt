// =============================================================================
// yf_sim.vlt : Verilator settings of the simulation builds
// =============================================================================
`verilator_config

// Engines as hierarchical blocks
// Each engine is verilated and compiled once as a library of its own and then
// instantiated, because a flat build of the 24 soft engines and 16 word
// decoders of the decoder does not finish.
hier_block -module "yf_siso"
hier_block -module "yf_bch_hd_word"
