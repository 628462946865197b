// =============================================================================
// yf_macro_1p_model.sv : simulation model of a one-port RAM macro
// =============================================================================

module yf_macro_1p_model #(
    parameter string       NAME  = "fakeram",
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  // ===========================================================================
  // Array
  // ===========================================================================
  // One access per cycle. A write stores the whole word and leaves rd_out as it
  // was, so rd_out changes only after the clock edge of a read. An unknown
  // enable, or an unknown write or address with the enable, spoils every word
  // and the read data, as the platform's own view does.
  logic [BITS-1:0] word_r[WORDS];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      foreach (word_r[i]) word_r[i] <= 'x;
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) begin
        word_r[addr_in] <= wd_in;
      end else begin
        rd_out <= word_r[addr_in];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%s: unknown we_in or addr_in in %m", NAME);

endmodule
