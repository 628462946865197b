// =============================================================================
// yf_regs_count.sv : saturating event counters with snapshot
// =============================================================================

module yf_regs_count
  import yf_pkg::*;
#(
    parameter int unsigned INCREMENT_W        = STC_TILE_COUNT_W,
    // counters from this one on add at most one per cycle
    parameter int unsigned FIRST_UNIT_COUNTER = int'(CNT_FAILED_BEATS),
    // largest increment, fewest cycles between two increments above one, parts
    parameter int unsigned INCREMENT_MAX      = 2 ** STC_TILE_COUNT_W - 1,
    parameter int unsigned INCREMENT_SPACING  = 1,
    parameter int unsigned COUNT_PARTS        = 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_snapshot,
    input  logic                                 i_clear,
    input  logic [COUNTERS-1:0][INCREMENT_W-1:0] i_increment,
    output logic [COUNTERS-1:0][  COUNTER_W-1:0] o_snapshot
);

  localparam int unsigned COUNT_PART_W = COUNTER_W / COUNT_PARTS;

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Increments, snapshot and clear are registered before they act, so they
  // keep their order and the snapshot rules hold for the event cycle at the
  // port. A counter is split into parts, and each part takes the carry of the
  // part below it one cycle later. The value seen by a snapshot adds the
  // carry still pending.
  logic                               snapshot_r;
  logic                               clear_r;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r <= 1'b0;
      clear_r    <= 1'b0;
    end else begin
      snapshot_r <= i_snapshot;
      clear_r    <= i_clear;
    end
  end

  // The snapshot takes the count before this cycle's increment. A clear
  // restarts from that increment, so it is not lost.
  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter
    logic [INCREMENT_W-1:0]                   increment_r;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_r;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_nxt;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_value;
    logic [COUNT_PARTS-1:1]                   part_full;
    logic [COUNT_PARTS-1:1]                   upper_full_r;
    logic [COUNT_PARTS-1:1]                   upper_full_nxt;
    logic [COUNT_PARTS-1:0]                   value_in;
    logic [COUNT_PARTS-2:0]                   carry_r;
    logic [COUNT_PARTS-2:0]                   carry_nxt;
    logic [ COUNT_PART_W:0]                   first_sum;
    logic                                     overflow;

    always_comb begin
      for (int i = 1; i < COUNT_PARTS; i++) begin
        part_full[i] = &part_r[i];
      end
    end

    // The full flags of the upper parts are taken one cycle late. A part
    // changes only with the carry from below, and the next carry from the
    // first part comes at least COUNT_PARTS cycles after the last (checked
    // below), so the flags above a pending carry are always current. Clear
    // and overflow set the parts, and the flags follow at once.
    assign upper_full_nxt = clear_r ? '0 : overflow ? '1 : part_full;

    // A pending carry that would pass every part above it means the count
    // has passed its maximum. The parts are set to all ones in the next
    // cycle, and until then the value reads as the maximum.
    always_comb begin
      overflow = 1'b0;
      for (int j = 0; j < COUNT_PARTS - 1; j++) begin
        logic passes;
        passes = 1'b1;
        for (int k = j + 1; k < COUNT_PARTS; k++) begin
          passes &= upper_full_r[k];
        end
        overflow |= carry_r[j] & passes;
      end
    end

    // counting
    always_comb begin
      first_sum    = (clear_r ? '0 : {1'b0, part_r[0]}) + (COUNT_PART_W + 1)'(increment_r);
      part_nxt[0]  = first_sum[COUNT_PART_W-1:0];
      carry_nxt[0] = first_sum[COUNT_PART_W];
      for (int i = 1; i < COUNT_PARTS; i++) begin
        part_nxt[i] = part_r[i] + COUNT_PART_W'(carry_r[i-1]);
      end
      for (int i = 1; i < COUNT_PARTS - 1; i++) begin
        carry_nxt[i] = carry_r[i-1] & part_full[i];
      end

      if (clear_r) begin
        for (int i = 1; i < COUNT_PARTS; i++) begin
          part_nxt[i] = '0;
        end
        for (int i = 1; i < COUNT_PARTS - 1; i++) begin
          carry_nxt[i] = 1'b0;
        end
      end else if (overflow) begin
        part_nxt  = '1;
        carry_nxt = '0;
      end
    end

    // Value with the pending carry added. At most one carry is pending, and
    // it reaches every part above it that is full.
    always_comb begin
      for (int i = 0; i < COUNT_PARTS; i++) begin
        value_in[i] = 1'b0;
        for (int j = 0; j < i; j++) begin
          logic passes;
          passes = 1'b1;
          for (int k = j + 1; k < i; k++) begin
            passes &= upper_full_r[k];
          end
          value_in[i] |= carry_r[j] & passes;
        end
        part_value[i] = part_r[i] + COUNT_PART_W'(value_in[i]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        increment_r   <= '0;
        part_r        <= '0;
        carry_r       <= '0;
        upper_full_r  <= '0;
        o_snapshot[n] <= '0;
      end else begin
        increment_r  <= i_increment[n];
        part_r       <= part_nxt;
        carry_r      <= carry_nxt;
        upper_full_r <= upper_full_nxt;
        if (snapshot_r) begin
          o_snapshot[n] <= count_value[n];
        end
      end
    end

    assign count_value[n] = overflow ? '1 : part_value;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (COUNTER_W % COUNT_PARTS != 0 || COUNT_PART_W < 3) begin : g_count_parts
    $error("yf_regs_count: counter parts do not split the counter evenly");
  end

  // An increment must leave a single carry out of the first part.
  if (INCREMENT_MAX > 2 ** COUNT_PART_W || INCREMENT_W > COUNT_PART_W + 1) begin : g_count_increment
    $error("yf_regs_count: increment too wide for the first counter part");
  end

  // After a carry the first part holds less than INCREMENT_MAX, so either
  // the spacing of the increments or the width of the part keeps two carries
  // COUNT_PARTS cycles apart.
  if (INCREMENT_SPACING < COUNT_PARTS
      && 2 ** COUNT_PART_W < COUNT_PARTS * INCREMENT_MAX) begin : g_count_spacing
    $error("yf_regs_count: carries closer than the carry chain is long");
  end

  function automatic logic [COUNTER_W-1:0] saturating_add(input logic [COUNTER_W-1:0] count,
                                                          input logic [INCREMENT_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  a_clear_with_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> i_snapshot)
  else $error("yf_regs_count: clear without snapshot");

  for (genvar n = FIRST_UNIT_COUNTER; n < COUNTERS; n++) begin : g_unit_check
    a_unit_increment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_increment[n] <= INCREMENT_W'(1))
    else $error("yf_regs_count: counter %0d adds more than one", n);
  end

  for (genvar n = 0; n < COUNTERS; n++) begin : g_count_check

    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !clear_r |=> count_value[n] == saturating_add(
        $past(count_value[n]), $past(g_counter[n].increment_r)
    ))
    else $error("yf_regs_count: counter %0d did not add its increment", n);

    a_count_after_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && clear_r |=> count_value[n] == COUNTER_W'($past(
        g_counter[n].increment_r
    )))
    else $error("yf_regs_count: counter %0d not cleared to its increment", n);

    a_one_carry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(g_counter[n].carry_r))
    else $error("yf_regs_count: counter %0d has two carries pending", n);

    for (genvar j = 0; j < COUNT_PARTS - 1; j++) begin : g_flags
      a_full_flags_current :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_counter[n].carry_r[j] |->
          g_counter[n].upper_full_r[COUNT_PARTS-1:j+1] == g_counter[n].part_full[COUNT_PARTS-1:j+1])
      else $error("yf_regs_count: counter %0d full flag stale above a carry", n);
    end

    // Only the first part of a row counter can keep a remainder beside its
    // carry.
    for (genvar i = (n < FIRST_UNIT_COUNTER) ? 1 : 0; i < COUNT_PARTS - 1; i++) begin : g_part
      a_carry_part_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_counter[n].carry_r[i] |-> g_counter[n].part_r[i] == '0)
      else $error("yf_regs_count: counter %0d has a carry pending above a nonzero part", n);
    end
  end
`endif

endmodule
