// =============================================================================
// yf_brd_enc_lane.sv : braided encoder parity and accumulators, one lane
// =============================================================================

module yf_brd_enc_lane
  import yf_pkg::*;
#(
    parameter int unsigned GROUP_W = $clog2(BRD_GROUPS_PER_ROW)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic [ BRD_GROUP_INFO_W-1:0] i_info,
    input  logic [          GROUP_W-1:0] i_group,
    input  logic                         i_advance,
    output logic [BRD_GROUP_CODED_W-1:0] o_coded
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned BCH_W = BRD_BCH_PARITY_W;
  localparam int unsigned PARITY_W = BRD_PARITY_W;
  localparam int unsigned COMPONENT_INFO_W = BRD_COMPONENT_W - PARITY_W;  // 239
  localparam int unsigned LAST_DEGREE = BRD_COMPONENT_W - 2;  // 254
  localparam int unsigned SLOTS = BRD_SPAN + 1;  // 22
  localparam int unsigned NEWEST_SLOT = SLOTS - 1;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(BRD_GROUPS_PER_ROW - 1);

  // x^16 + x^14 + x^13 + x^11 + x^10 + x^9 + x^8 + x^6 + x^5 + x + 1
  localparam logic [BCH_W:0] GENERATOR = 17'h1_6F63;

  typedef logic [PARITY_W-1:0] column_t;
  typedef column_t [COMPONENT_INFO_W-1:0] column_table_t;

  // Column k is the parity that a one in component bit k adds. Bit p holds the
  // coefficient of x^(15-p) in x^(254-k) mod g(x), and bit 16 the overall
  // parity of the one and of those remainder bits.
  function automatic column_table_t build_columns();
    column_table_t             columns;
    logic          [BCH_W-1:0] remainder;
    logic                      carry;

    columns   = '0;
    remainder = BCH_W'(1);
    for (int unsigned degree = 0; degree <= LAST_DEGREE; degree++) begin
      if (LAST_DEGREE - degree < COMPONENT_INFO_W) begin
        for (int unsigned bit_index = 0; bit_index < BCH_W; bit_index++) begin
          columns[LAST_DEGREE-degree][bit_index] = remainder[BCH_W-1-bit_index];
        end
        columns[LAST_DEGREE-degree][BCH_W] = ~^remainder;
      end

      carry     = remainder[BCH_W-1];
      remainder = remainder << 1;
      if (carry) begin
        remainder ^= GENERATOR[BCH_W-1:0];
      end
    end
    return columns;
  endfunction

  localparam column_table_t COLUMNS = build_columns();

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  // Slot s holds the front parity of the components of block row R + s, with
  // R the block row of the group in the input stage. Block column C feeds
  // slot 21 - 2C. Slot 0 is still read while slot 21 fills, so the slots
  // number one more than the span.
  column_t                                      acc_r         [      SLOTS][         BRD_B];
  column_t                                      acc_nxt       [      SLOTS][         BRD_B];
  column_t                                      update        [      SLOTS][         BRD_B];
  column_t                                      early_column  [BRD_COLUMNS][BRD_GROUP_ROWS];
  column_t                                      late_column   [BRD_COLUMNS][BRD_GROUP_ROWS];

  logic                                         late_valid_r;
  logic    [       GROUP_W-1:0]                 late_group_r;
  logic    [BRD_GROUP_ROWS-1:0][  PARITY_W-1:0] late_parity_r;
  logic    [BRD_GROUP_ROWS-1:0][  PARITY_W-1:0] parity;
  logic    [BRD_GROUP_ROWS-1:0][BRD_INFO_W-1:0] info;
  logic                                         late_shifted;
  logic                                         shift;

  always_comb begin
    for (int unsigned row = 0; row < BRD_GROUP_ROWS; row++) begin
      info[row] = i_info[BRD_INFO_W*row+:BRD_INFO_W];
    end
  end

  assign shift        = i_advance && (i_group == LAST_GROUP);
  assign late_shifted = (late_group_r == LAST_GROUP);

  // columns of the group rows
  always_comb begin
    early_column = '{default: '0};
    late_column  = '{default: '0};
    for (int unsigned block_column = 0; block_column < BRD_COLUMNS; block_column++) begin
      for (int unsigned row = 0; row < BRD_GROUP_ROWS; row++) begin
        for (int unsigned group = 0; group < BRD_GROUPS_PER_ROW; group++) begin
          if (i_group == GROUP_W'(group)) begin
            early_column[block_column][row] = COLUMNS[BRD_B*block_column+BRD_GROUP_ROWS*group+row];
          end
          if (late_group_r == GROUP_W'(group)) begin
            late_column[block_column][row] = COLUMNS[BRD_B*block_column+BRD_GROUP_ROWS*group+row];
          end
        end
      end
    end
  end

  // Information columns are added when the group leaves the input stage, and
  // parity columns one cycle later from late_parity_r. A group that closed its
  // block row has shifted the slots by then, so its parity goes one slot lower.
  always_comb begin
    update = '{default: '0};
    for (int unsigned column = 0; column < BRD_N; column++) begin
      for (int unsigned row = 0; row < BRD_GROUP_ROWS; row++) begin
        if (column < BRD_INFO_W) begin
          if (i_advance && info[row][column]) begin
            update[BRD_SPAN-2*(column/BRD_B)][column%BRD_B] ^= early_column[column/BRD_B][row];
          end
        end else if (late_valid_r && late_parity_r[row][column-BRD_INFO_W]) begin
          if (late_shifted) begin
            update[BRD_SPAN-1-2*(column/BRD_B)][column%BRD_B] ^= late_column[column/BRD_B][row];
          end else begin
            update[BRD_SPAN-2*(column/BRD_B)][column%BRD_B] ^= late_column[column/BRD_B][row];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned component = 0; component < BRD_B; component++) begin
        if (!shift) begin
          acc_nxt[slot][component] = acc_r[slot][component] ^ update[slot][component];
        end else if (slot < NEWEST_SLOT) begin
          acc_nxt[slot][component] = acc_r[slot+1][component] ^ update[slot+1][component];
        end else begin
          acc_nxt[slot][component] = '0;
        end
      end
    end
  end

  // zero history at every start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r <= '{default: '0};
    end else begin
      acc_r <= acc_nxt;
    end
  end

  // ===========================================================================
  // Parity of the group
  // ===========================================================================
  always_comb begin
    for (int unsigned row = 0; row < BRD_GROUP_ROWS; row++) begin
      parity[row] = '0;
      for (int unsigned group = 0; group < BRD_GROUPS_PER_ROW; group++) begin
        if (i_group == GROUP_W'(group)) begin
          parity[row] = acc_r[0][BRD_GROUP_ROWS*group+row];
        end
      end

      for (int unsigned column = 0; column < BRD_INFO_W; column++) begin
        parity[row] ^= {PARITY_W{info[row][column]}} & COLUMNS[BRD_N+column];
      end

      o_coded[BRD_N*row+:BRD_N] = {parity[row], info[row]};
    end
  end

  // ===========================================================================
  // Parity columns for the accumulators
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      late_valid_r <= 1'b0;
      late_group_r <= '0;
    end else begin
      late_valid_r <= i_advance;
      if (i_advance) begin
        late_group_r <= i_group;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      late_parity_r <= parity;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_clear, i_advance}))
  else $error("yf_brd_enc_lane: unknown clear or advance");

  a_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_advance |-> !$isunknown(
      i_group
  ))
  else $error("yf_brd_enc_lane: unknown group position");

  a_parity_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_advance |-> !$isunknown(
      parity
  ))
  else $error("yf_brd_enc_lane: unknown parity");

  // a closing group is followed by the first group of the next block row
  a_late_not_shifting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      late_valid_r && late_shifted |-> !shift)
  else $error("yf_brd_enc_lane: ring shifted twice in a row");

`endif

endmodule
