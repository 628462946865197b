// =============================================================================
// yf_stc_enc_parity.sv : staircase row parities and left accumulators
// =============================================================================

module yf_stc_enc_parity
  import yf_pkg::*;
#(
    localparam int unsigned PAIR_INFO_W   = 2 * STC_INFO_W,   // 956
    localparam int unsigned PAIR_W        = 2 * STC_COLUMNS,  // 1020
    localparam int unsigned PAIR_PARITY_W = 2 * STC_PARITY_W  // 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [  PAIR_INFO_W-1:0] i_info,
    input  logic                     i_zero_left,
    input  logic                     i_shift,
    output logic [PAIR_PARITY_W-1:0] o_parity,
    input  logic                     i_fold,
    input  logic                     i_fold_restart,
    input  logic                     i_fold_last,
    input  logic [       PAIR_W-1:0] i_fold_rows
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned PARITY_W = STC_PARITY_W;
  localparam int unsigned WORDS = STC_COLUMNS / 2;  // 255 column pairs
  localparam int unsigned LEFT_SHIFT = STC_COMPONENT_W - STC_ROWS;  // x^510
  localparam logic [PARITY_W-1:0] GENERATOR = STC_GENERATOR[PARITY_W-1:0];

  typedef logic [PARITY_W-1:0] remainder_t;
  typedef logic [PARITY_W-1:0][STC_INFO_W-1:0] info_masks_t;
  typedef logic [PARITY_W-1:0][PARITY_W-1:0] left_masks_t;

  function automatic remainder_t times_x(input remainder_t value);
    return {value[PARITY_W-2:0], 1'b0} ^ (value[PARITY_W-1] ? GENERATOR : '0);
  endfunction

  // Parity bit p is the coefficient of x^(31-p). Information bit j of a row
  // is component bit 512 + j and adds x^(509-j) mod g(x). Accumulator bit e
  // stands for x^e of the Horner sum and adds x^(510+e) mod g(x).
  function automatic info_masks_t build_info_masks();
    info_masks_t masks;
    remainder_t  power;

    for (int unsigned p = 0; p < PARITY_W; p++) begin
      masks[p] = '0;
    end
    power = remainder_t'(1);
    for (int unsigned degree = 0; degree < STC_COMPONENT_W - STC_ROWS; degree++) begin
      if (degree >= PARITY_W) begin
        for (int unsigned p = 0; p < PARITY_W; p++) begin
          masks[p][STC_COMPONENT_W-STC_ROWS-1-degree] = power[PARITY_W-1-p];
        end
      end
      power = times_x(power);
    end
    return masks;
  endfunction

  function automatic left_masks_t build_left_masks();
    left_masks_t masks;
    remainder_t  power;

    masks = '0;
    power = remainder_t'(1);
    for (int unsigned degree = 0; degree < LEFT_SHIFT + PARITY_W; degree++) begin
      if (degree >= LEFT_SHIFT) begin
        for (int unsigned p = 0; p < PARITY_W; p++) begin
          masks[p][degree-LEFT_SHIFT] = power[PARITY_W-1-p];
        end
      end
      power = times_x(power);
    end
    return masks;
  endfunction

  localparam info_masks_t INFO_MASKS = build_info_masks();
  localparam left_masks_t LEFT_MASKS = build_left_masks();

  // ===========================================================================
  // Left shift register
  // ===========================================================================
  // Word w holds the Horner sums of columns 2w and 2w + 1 of the previous
  // block. The head word serves row pair w + 1 and then leaves.
  logic       [PAIR_PARITY_W-1:0] left_r  [      WORDS];
  remainder_t                     acc_fold[STC_COLUMNS];

  always_ff @(posedge i_clk) begin
    if (i_fold && i_fold_last) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        left_r[w] <= {acc_fold[2*w+1], acc_fold[2*w]};
      end
    end else if (i_shift) begin
      for (int unsigned w = 0; w + 1 < WORDS; w++) begin
        left_r[w] <= left_r[w+1];
      end
      left_r[WORDS-1] <= '0;
    end
  end

  // ===========================================================================
  // Row parities
  // ===========================================================================
  logic [1:0][STC_INFO_W-1:0] info_row;
  logic [1:0][  PARITY_W-1:0] left_row;

  assign info_row = i_info;
  assign left_row = i_zero_left ? '0 : left_r[0];

  always_comb begin
    for (int unsigned row = 0; row < 2; row++) begin
      for (int unsigned p = 0; p < PARITY_W; p++) begin
        o_parity[PARITY_W*row+p] = ^(info_row[row] & INFO_MASKS[p]) ^
            ^(left_row[row] & LEFT_MASKS[p]);
      end
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  // One Horner step per row pair, a = a x^2 + b[2p] x + b[2p+1] mod g(x).
  // Row pair 0 starts from zero, so nothing is cleared between blocks.
  remainder_t                   acc_r       [STC_COLUMNS];
  logic       [STC_COLUMNS-1:0] first_bits;
  logic       [STC_COLUMNS-1:0] second_bits;

  assign first_bits  = i_fold_rows[STC_COLUMNS-1:0];
  assign second_bits = i_fold_rows[PAIR_W-1:STC_COLUMNS];

  always_comb begin
    for (int unsigned column = 0; column < STC_COLUMNS; column++) begin
      acc_fold[column] = times_x(i_fold_restart ? '0 : acc_r[column]);
      acc_fold[column][0] ^= first_bits[column];
      acc_fold[column] = times_x(acc_fold[column]);
      acc_fold[column][0] ^= second_bits[column];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fold) begin
      acc_r <= acc_fold;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (STC_COLUMNS % 2 != 0 || STC_ZERO_ROWS != 2 || STC_ROWS != 2 * (WORDS + 1)) begin : g_shape
    $error("yf_stc_enc_parity: block shape does not fit the column pair words");
  end

  if (STC_GENERATOR[PARITY_W] != 1'b1 || GENERATOR[0] != 1'b1) begin : g_generator
    $error("yf_stc_enc_parity: generator is not of degree 32 with a constant term");
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_fold, i_shift}))
  else $error("yf_stc_enc_parity: unknown fold or shift");

  a_fold_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fold |-> !$isunknown(
      {i_fold_restart, i_fold_last}
  ))
  else $error("yf_stc_enc_parity: unknown restart or last flag of a fold");

  // The block that loads the shift register has its last row pair in the
  // fold, so no row pair of the next one can read the head in that cycle.
  a_load_not_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fold && i_fold_last && i_shift))
  else $error("yf_stc_enc_parity: shift register loaded and shifted together");
`endif

endmodule
