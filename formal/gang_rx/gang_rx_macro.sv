// =============================================================================
// gang_rx_macro.sv : proof model of the 64 x 64 register file macro
// =============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // Only the low KEPT bits of a word are stored, and the rest reads as 0. The
  // words are a packed array, so that the harness can state what they hold.
  // A read of the word being written returns the old word.
  localparam int unsigned KEPT = 26;

  logic [63:0][KEPT-1:0] word_r;
  logic [KEPT-1:0]       read_r;

  for (genvar a = 0; a < 64; a++) begin : g_word
    always_ff @(posedge wclk) begin
      if (wen_in && waddr_in == 6'(a)) begin
        word_r[a] <= (word_r[a] & ~wmask_in[KEPT-1:0]) | (wdata_in[KEPT-1:0] & wmask_in[KEPT-1:0]);
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      read_r <= word_r[raddr_in];
    end
  end

  assign rdata_out = 64'(read_r);

endmodule
