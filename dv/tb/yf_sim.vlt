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

// Testbench left out of the coverage
// Only the coverage of the design is read, and the counters of the testbench
// would otherwise be inlined with its tasks into the one coroutine of the
// tests. The tasks of the bus-functional models stay inlined, because a
// no_inline_task is rejected on a task that writes variables of its module or
// package (IMPURE), and on the bus outputs that the same module also drives
// with nonblocking assignments (BLKANDNBLK).
coverage_off -file "*/dv/tb/*"
