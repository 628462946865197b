// =============================================================================
// yf_stc_win_timing.sv : staircase window periods, slots and pointers
// =============================================================================

module yf_stc_win_timing
  import yf_pkg::*;
  import yf_stc_win_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_beat,
    input  logic                       i_flush,
    // arrival
    input  logic                       i_complete,
    input  logic       [          7:0] i_complete_row,
    output logic                       o_hard_half,
    output logic                       o_sign_half,
    // pair decodes
    output stw_issue_t [ STW_TRIP-1:0] o_issue,
    // D and G accesses of this beat
    output stw_access_t                o_row_read,
    output stw_access_t                o_row_write,
    output stw_access_t                o_column_read,
    output stw_access_t                o_column_write,
    output stw_access_t                o_hard_write,
    output stw_access_t                o_egress_read,
    output stw_access_t                o_sign_write,
    output stw_access_t                o_sign_read,
    // block read by egress
    output logic                       o_egress_first,
    output logic       [          2:0] o_egress_slot,
    output logic       [          2:0] o_egress_next_slot
);

  localparam logic [STW_PERIOD_BEAT_W-1:0] PERIOD_BEAT_MAX = '1;

  // ===========================================================================
  // Period and window counters
  // ===========================================================================
  // A period starts in the beat after tile row 31 of its block is complete,
  // which is the beat after the arrival completes that row.
  logic                         arm_r;
  logic [                  2:0] arm_block_r;
  logic                         running_r;
  logic                         seen_r;
  logic [STW_PERIOD_BEAT_W-1:0] period_beat_r;
  logic [                  2:0] period_block_r;
  logic [                  2:0] period_count_r;
  logic [                  2:0] period_slot_r;
  logic [                  2:0] window_r;
  logic [                  5:0] window_beat_r;
  logic [                  2:0] group_r;
  logic [                  3:0] group_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      arm_r          <= 1'b0;
      arm_block_r    <= '0;
      running_r      <= 1'b0;
      seen_r         <= 1'b0;
      period_beat_r  <= '0;
      period_block_r <= '0;
      period_count_r <= '0;
      period_slot_r  <= '0;
      window_r       <= 3'(STW_PAIRS);
      window_beat_r  <= '0;
      group_r        <= '0;
      group_beat_r   <= '0;
    end else if (i_beat) begin
      if (i_complete && i_complete_row[4:0] == 5'd31) begin
        arm_r       <= 1'b1;
        arm_block_r <= i_complete_row[7:5];
      end else begin
        arm_r <= 1'b0;
      end

      if (arm_r) begin
        running_r      <= 1'b1;
        seen_r         <= 1'b1;
        period_beat_r  <= '0;
        period_block_r <= arm_block_r;
        period_count_r <= !seen_r ? 3'd0 : (period_count_r == 3'd7) ? 3'd7 : period_count_r + 3'd1;
        period_slot_r  <= !seen_r ? 3'd0 : slot_add(period_slot_r, 4'd1);
        window_r       <= '0;
        window_beat_r  <= '0;
        group_r        <= '0;
        group_beat_r   <= '0;
      end else if (running_r) begin
        if (period_beat_r != PERIOD_BEAT_MAX) begin
          period_beat_r <= period_beat_r + 1'b1;
        end
        if (window_r < 3'(STW_PAIRS)) begin
          if (window_beat_r == 6'(STW_WINDOW - 1)) begin
            window_r      <= window_r + 3'd1;
            window_beat_r <= '0;
            group_r       <= '0;
            group_beat_r  <= '0;
          end else begin
            window_beat_r <= window_beat_r + 6'd1;
            if (group_beat_r == 4'(STW_GROUP + STW_GAP - 1)) begin
              group_r      <= group_r + 3'd1;
              group_beat_r <= '0;
            end else begin
              group_beat_r <= group_beat_r + 4'd1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Issues
  // ===========================================================================
  // Window w of period n decodes pair n - 4 + w. A pair below 0 keeps its
  // beats and its bank reservations but makes no access.
  stw_issue_t                   issue_now;
  stw_issue_t [STW_TRIP-1:1]    issue_r;
  logic       [          3:0]   pair_count;

  assign pair_count = 4'(period_count_r) + 4'(window_r);

  always_comb begin
    issue_now.issue = running_r && window_r < 3'(STW_PAIRS) &&
        group_beat_r < 4'(STW_GROUP) && group_r < 3'(STW_GROUPS);
    issue_now.live = pair_count >= 4'(STW_PAIRS - 1);
    issue_now.first = pair_count == 4'(STW_PAIRS - 1);
    issue_now.block = period_block_r + 3'(STW_PAIRS - 1) + window_r;
    issue_now.slot = slot_add(period_slot_r, 4'd2 + 4'(window_r));
    issue_now.q = {group_r[1:0], group_beat_r[2:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_r <= '0;
    end else if (i_beat) begin
      issue_r <= {issue_r[STW_TRIP-2:1], issue_now};
    end
  end

  assign o_issue = {issue_r, issue_now};

  // ===========================================================================
  // Banks reserved by the decodes
  // ===========================================================================
  // D banks fall in four classes of 32 by block parity and tile row parity.
  // A row stream takes one class, a column stream half of both classes of its
  // block parity.
  stw_issue_t      row_write_issue;
  stw_issue_t      column_write_issue;
  logic            column_write_held;
  logic            column_write_last;
  logic            column_write_now;
  logic [1:0][1:0] busy;

  // Tile column u is written 10 beats after the read of issue u + 1, and
  // tile column 31 one beat after the column 30 write would fall.
  assign row_write_issue = o_issue[STW_ROW_WRITE];
  assign column_write_held = o_issue[STW_COLUMN_WRITE].issue && o_issue[STW_COLUMN_WRITE].q != '0;
  assign column_write_last = o_issue[STW_COLUMN_WRITE+1].issue && o_issue[STW_COLUMN_WRITE+1].q == '1;
  assign column_write_now = column_write_held || column_write_last;
  assign column_write_issue = column_write_held ? o_issue[STW_COLUMN_WRITE] : o_issue[STW_COLUMN_WRITE+1];

  always_comb begin
    busy = '0;
    if (issue_now.issue) begin
      busy[issue_now.block[0]][issue_now.q[0]] = 1'b1;
      if (!issue_now.first) begin
        busy[!issue_now.block[0]] = 2'b11;
      end
    end
    if (row_write_issue.issue) begin
      busy[row_write_issue.block[0]][row_write_issue.q[0]] = 1'b1;
    end
    if (column_write_now && column_write_issue.live && !column_write_issue.first) begin
      busy[!column_write_issue.block[0]] = 2'b11;
    end
  end

  // ===========================================================================
  // Decode accesses
  // ===========================================================================
  always_comb begin
    o_row_read.enable = i_beat && issue_now.issue && issue_now.live;
    o_row_read.block  = issue_now.block;
    o_row_read.index  = issue_now.q;

    o_column_read.enable = o_row_read.enable && !issue_now.first;
    o_column_read.block  = issue_now.block - 3'd1;
    o_column_read.index  = issue_now.q;

    o_row_write.enable = i_beat && row_write_issue.issue && row_write_issue.live;
    o_row_write.block  = row_write_issue.block;
    o_row_write.index  = row_write_issue.q;

    o_column_write.enable = i_beat && column_write_now && column_write_issue.live &&
        !column_write_issue.first;
    o_column_write.block = column_write_issue.block - 3'd1;
    o_column_write.index = column_write_held ? column_write_issue.q - 5'd1 : 5'd31;
  end

  // ===========================================================================
  // Tile rows waiting for their writes
  // ===========================================================================
  // A complete tile row waits in its ring half for its D and G writes. The
  // G buffers take the blocks of the lock mod 7.
  logic       hard_pending_r;
  logic [7:0] hard_row_r;
  logic       sign_pending_r;
  logic [7:0] sign_row_r;
  logic [2:0] sign_block_r;
  logic [2:0] arrival_block_r;
  logic       hard_grant;
  logic       sign_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hard_pending_r  <= 1'b0;
      sign_pending_r  <= 1'b0;
      arrival_block_r <= '0;
    end else if (i_beat) begin
      if (i_complete) begin
        hard_pending_r <= 1'b1;
        sign_pending_r <= 1'b1;
        if (i_complete_row[4:0] == 5'd31) begin
          arrival_block_r <= sign_block_next(arrival_block_r);
        end
      end else begin
        if (hard_grant) hard_pending_r <= 1'b0;
        if (sign_grant) sign_pending_r <= 1'b0;
      end
    end
  end

  // reset with the flags, so that every lock starts from one state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hard_row_r   <= '0;
      sign_row_r   <= '0;
      sign_block_r <= '0;
    end else if (i_beat && i_complete) begin
      hard_row_r   <= i_complete_row;
      sign_row_r   <= i_complete_row;
      sign_block_r <= arrival_block_r;
    end
  end

  assign o_hard_half = hard_row_r[0];
  assign o_sign_half = sign_row_r[0];

  // ===========================================================================
  // Arrival writes
  // ===========================================================================
  logic egress_read;

  assign hard_grant = i_beat && hard_pending_r && !busy[hard_row_r[5]][hard_row_r[0]];
  assign sign_grant = i_beat && sign_pending_r && !egress_read;

  always_comb begin
    o_hard_write.enable = hard_grant;
    o_hard_write.block  = hard_row_r[7:5];
    o_hard_write.index  = hard_row_r[4:0];
    o_sign_write.enable = sign_grant;
    o_sign_write.block  = sign_block_r;
    o_sign_write.index  = sign_row_r[4:0];
  end

  // ===========================================================================
  // Egress
  // ===========================================================================
  // Egress reads block n - 5 from beat 50 of period n. Tile row t is released
  // in beat 50 + 8t and read in the first beat from then whose D banks are
  // free of the decodes and of the arrival. The last rows may spill into the
  // next period, so the release runs on its own counters.
  logic       egress_active_r;
  logic [4:0] egress_row_r;
  logic [5:0] egress_released_r;
  logic [2:0] egress_pitch_r;
  logic [2:0] egress_block_r;
  logic [2:0] egress_sign_block_r;
  logic [2:0] egress_slot_r;
  logic [2:0] egress_next_slot_r;
  logic       egress_first_r;
  logic       egress_start;
  logic       egress_clash;

  assign egress_start = i_beat && running_r && !arm_r &&
      period_beat_r == STW_PERIOD_BEAT_W'(STW_EGRESS_START - 1) &&
      period_count_r >= 3'(STW_EGRESS_PERIODS);

  assign egress_clash = hard_grant && hard_row_r[5] == egress_block_r[0] &&
      hard_row_r[0] == egress_row_r[0];

  assign egress_read = i_beat && egress_active_r && (6'(egress_row_r) < egress_released_r) &&
      !busy[egress_block_r[0]][egress_row_r[0]] && !egress_clash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      egress_active_r     <= 1'b0;
      egress_row_r        <= '0;
      egress_released_r   <= '0;
      egress_pitch_r      <= '0;
      egress_block_r      <= '0;
      egress_sign_block_r <= '0;
      egress_slot_r       <= '0;
      egress_next_slot_r  <= '0;
      egress_first_r      <= 1'b0;
    end else if (egress_start) begin
      egress_active_r     <= 1'b1;
      egress_row_r        <= '0;
      egress_released_r   <= 6'd1;
      egress_pitch_r      <= '0;
      egress_block_r      <= period_block_r - 3'(STW_EGRESS_PERIODS);
      egress_sign_block_r <= (period_count_r == 3'(STW_EGRESS_PERIODS)) ? 3'd0 :
          sign_block_next(egress_sign_block_r);
      egress_slot_r       <= slot_add(period_slot_r, 4'd1);
      egress_next_slot_r  <= slot_add(period_slot_r, 4'd2);
      egress_first_r      <= period_count_r == 3'(STW_EGRESS_PERIODS);
    end else if (i_beat && egress_active_r) begin
      egress_pitch_r <= egress_pitch_r + 3'd1;
      if (egress_pitch_r == 3'(STW_EGRESS_PITCH - 1) && egress_released_r != 6'(STW_TILES)) begin
        egress_released_r <= egress_released_r + 6'd1;
      end
      if (egress_read) begin
        egress_row_r <= egress_row_r + 5'd1;
        if (egress_row_r == 5'(STW_TILES - 1)) begin
          egress_active_r <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    o_egress_read.enable = egress_read;
    o_egress_read.block  = egress_block_r;
    o_egress_read.index  = egress_row_r;
    o_sign_read.enable   = egress_read;
    o_sign_read.block    = egress_sign_block_r;
    o_sign_read.index    = egress_row_r;
  end

  assign o_egress_first     = egress_first_r;
  assign o_egress_slot      = egress_slot_r;
  assign o_egress_next_slot = egress_next_slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Pointer distances are taken mod 8 on the block positions of the lock.
  // The arrival leads, the decodes of period n touch blocks n - 5 to n, and
  // egress trails with block n - 5 or, late in its read, n - 6.
  logic [2:0] arrival_lead;
  logic [2:0] hard_lead;
  logic [2:0] sign_lead;
  logic [2:0] egress_lag;
  logic [2:0] row_write_lead;

  assign arrival_lead   = i_complete_row[7:5] - issue_now.block;
  assign hard_lead      = hard_row_r[7:5] - egress_block_r;
  assign sign_lead      = sign_row_r[7:5] - egress_block_r;
  assign egress_lag     = period_block_r - egress_block_r;
  assign row_write_lead = i_complete_row[7:5] - row_write_issue.block;

`ifndef SYNTHESIS
  // a decode reads only blocks the arrival has completed and written
  a_decode_behind_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(issue_now.issue && issue_now.live) || (arrival_lead >= 3'd1 && arrival_lead <= 3'd5 &&
      !(hard_pending_r && hard_row_r[7:5] == issue_now.block) &&
      3'(hard_row_r[7:5] - issue_now.block) <= 3'd5))
  else $error("yf_stc_win_timing: decode of block %0d overtakes the arrival", issue_now.block);

  a_write_behind_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(row_write_issue.issue && row_write_issue.live) ||
      (row_write_lead >= 3'd1 && row_write_lead <= 3'd5))
  else $error("yf_stc_win_timing: row write of block %0d overtakes the arrival",
              row_write_issue.block);

  // egress reads a block after its last decode and after the last decode
  // of the pair that holds its columns
  a_egress_behind_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !egress_read || ((egress_lag == 3'(STW_EGRESS_PERIODS) && window_r != '0) ||
      egress_lag == 3'(STW_EGRESS_PERIODS + 1)))
  else $error("yf_stc_win_timing: egress of block %0d overtakes the decodes", egress_block_r);

  // the arrival writes a D position and a G buffer only after egress left it
  a_hard_behind_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(hard_grant && egress_active_r) || hard_lead >= 3'd5)
  else $error("yf_stc_win_timing: arrival of block %0d overtakes egress", hard_row_r[7:5]);

  a_sign_behind_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(sign_grant && egress_active_r) || (sign_lead >= 3'd5 &&
      (sign_lead != 3'(STW_SIGN_BLOCKS) || sign_row_r[4:0] < egress_row_r)))
  else $error("yf_stc_win_timing: sign tile row %0d overtakes egress", sign_row_r);

  // the five pair windows end before the next period starts
  a_period_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_beat && arm_r && running_r) || window_r == 3'(STW_PAIRS))
  else $error("yf_stc_win_timing: period starts inside a pair window");

  // egress of a block ends before the next block starts
  a_egress_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !egress_start || !egress_active_r)
  else $error("yf_stc_win_timing: egress of a block starts before the last one ended");

  // a ring half is reused only after its tile row reached D and G
  a_hard_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_beat && i_complete) || !hard_pending_r || hard_grant)
  else $error("yf_stc_win_timing: tile row %0d complete before tile row %0d reached D",
              i_complete_row, hard_row_r);

  a_sign_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_beat && i_complete) || !sign_pending_r || sign_grant)
  else $error("yf_stc_win_timing: tile row %0d complete before tile row %0d reached G",
              i_complete_row, sign_row_r);

  // arrival and egress never share a D class
  a_hard_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(hard_grant && egress_read && hard_row_r[5] == egress_block_r[0] &&
        hard_row_r[0] == egress_row_r[0]))
  else $error("yf_stc_win_timing: arrival and egress in one D class");

`ifndef FORMAL
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({hard_grant, sign_grant, egress_read, busy, issue_now}))
  else $error("yf_stc_win_timing: unknown control");
`endif
`endif

endmodule
