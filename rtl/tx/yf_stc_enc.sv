// =============================================================================
// yf_stc_enc.sv : staircase encoder with Hamming inner code
// =============================================================================

module yf_stc_enc
  import yf_pkg::*;
#(
    localparam int unsigned PAIR_INFO_W = 2 * STC_INFO_W,    // 956
    localparam int unsigned CODED_W     = HAM_WORDS * HAM_N  // 1024
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_run,
    input  logic                   i_info_valid,
    output logic                   o_info_ready,
    input  logic [PAIR_INFO_W-1:0] i_info,
    output logic                   o_coded_valid,
    input  logic                   i_coded_ready,
    output logic [    CODED_W-1:0] o_coded,
    output logic                   o_coded_first
);

endmodule
