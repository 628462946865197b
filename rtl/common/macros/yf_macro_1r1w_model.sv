// =============================================================================
// yf_macro_1r1w_model.sv : simulation model of a register file macro
// =============================================================================

module yf_macro_1r1w_model #(
    parameter string       NAME  = "fakeregfile",
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in
);

  // ===========================================================================
  // Array
  // ===========================================================================
  // A read of the word being written at the same edge returns the old word.
  // rdata_out changes only after the clock edge of a read. An unknown write
  // enable or write address spoils every word, and an unknown read enable or
  // read address the read data.
  logic [BITS-1:0] word_r[WORDS];

  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      foreach (word_r[i]) word_r[i] <= 'x;
    end else if (wen_in) begin
      word_r[waddr_in] <= (word_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= word_r[raddr_in];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_read_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("%s: unknown raddr_in in %m", NAME);

  a_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("%s: unknown waddr_in or wmask_in in %m", NAME);

endmodule
