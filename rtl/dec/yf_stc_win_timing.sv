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
    input  logic        [         7:0] i_complete_row,
    output logic                       o_hard_half,
    output logic                       o_sign_half,
    // pair decodes
    output stw_issue_t  [STW_TRIP-1:0] o_issue,
    // D and G accesses of the next beat, for the registers at the macros
    output stw_beat_t                  o_next,
    // egress read of this beat
    output stw_access_t                o_egress_read,
    // block read by egress
    output logic                       o_egress_first,
    output logic        [         2:0] o_egress_slot,
    output logic        [         2:0] o_egress_next_slot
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

  logic                         arm_nxt;
  logic [                  2:0] arm_block_nxt;
  logic                         running_nxt;
  logic                         seen_nxt;
  logic [STW_PERIOD_BEAT_W-1:0] period_beat_nxt;
  logic [                  2:0] period_block_nxt;
  logic [                  2:0] period_count_nxt;
  logic [                  2:0] period_slot_nxt;
  logic [                  2:0] window_nxt;
  logic [                  5:0] window_beat_nxt;
  logic [                  2:0] group_nxt;
  logic [                  3:0] group_beat_nxt;

  // next values, taken in a beat only
  always_comb begin
    arm_nxt          = arm_r;
    arm_block_nxt    = arm_block_r;
    running_nxt      = running_r;
    seen_nxt         = seen_r;
    period_beat_nxt  = period_beat_r;
    period_block_nxt = period_block_r;
    period_count_nxt = period_count_r;
    period_slot_nxt  = period_slot_r;
    window_nxt       = window_r;
    window_beat_nxt  = window_beat_r;
    group_nxt        = group_r;
    group_beat_nxt   = group_beat_r;

    if (i_complete && i_complete_row[4:0] == 5'd31) begin
      arm_nxt       = 1'b1;
      arm_block_nxt = i_complete_row[7:5];
    end else begin
      arm_nxt = 1'b0;
    end

    if (arm_r) begin
      running_nxt      = 1'b1;
      seen_nxt         = 1'b1;
      period_beat_nxt  = '0;
      period_block_nxt = arm_block_r;
      period_count_nxt = !seen_r ? 3'd0 : (period_count_r == 3'd7) ? 3'd7 : period_count_r + 3'd1;
      period_slot_nxt  = !seen_r ? 3'd0 : slot_add(period_slot_r, 4'd1);
      window_nxt       = '0;
      window_beat_nxt  = '0;
      group_nxt        = '0;
      group_beat_nxt   = '0;
    end else if (running_r) begin
      if (period_beat_r != PERIOD_BEAT_MAX) begin
        period_beat_nxt = period_beat_r + 1'b1;
      end
      if (window_r < 3'(STW_PAIRS)) begin
        if (window_beat_r == 6'(STW_WINDOW - 1)) begin
          window_nxt      = window_r + 3'd1;
          window_beat_nxt = '0;
          group_nxt       = '0;
          group_beat_nxt  = '0;
        end else begin
          window_beat_nxt = window_beat_r + 6'd1;
          if (group_beat_r == 4'(STW_GROUP + STW_GAP - 1)) begin
            group_nxt      = group_r + 3'd1;
            group_beat_nxt = '0;
          end else begin
            group_beat_nxt = group_beat_r + 4'd1;
          end
        end
      end
    end
  end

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
      arm_r          <= arm_nxt;
      arm_block_r    <= arm_block_nxt;
      running_r      <= running_nxt;
      seen_r         <= seen_nxt;
      period_beat_r  <= period_beat_nxt;
      period_block_r <= period_block_nxt;
      period_count_r <= period_count_nxt;
      period_slot_r  <= period_slot_nxt;
      window_r       <= window_nxt;
      window_beat_r  <= window_beat_nxt;
      group_r        <= group_nxt;
      group_beat_r   <= group_beat_nxt;
    end
  end

  // ===========================================================================
  // Issues
  // ===========================================================================
  // Window w of period n decodes pair n - 4 + w. A pair below 0 keeps its
  // beats and its bank reservations but makes no access.
  function automatic stw_issue_t issue_at(logic running, logic [2:0] window, logic [2:0] group,
                                          logic [3:0] group_beat, logic [2:0] period_count,
                                          logic [2:0] period_block, logic [2:0] period_slot);
    stw_issue_t issue;
    logic [3:0] pair_count;
    pair_count = 4'(period_count) + 4'(window);
    issue.issue = running && window < 3'(STW_PAIRS) && group_beat < 4'(STW_GROUP) &&
        group < 3'(STW_GROUPS);
    issue.live = pair_count >= 4'(STW_PAIRS - 1);
    issue.first = pair_count == 4'(STW_PAIRS - 1);
    issue.block = period_block + 3'(STW_PAIRS - 1) + window;
    issue.slot = slot_add(period_slot, 4'd2 + 4'(window));
    issue.q = {group[1:0], group_beat[2:0]};
    return issue;
  endfunction

  stw_issue_t                issue_now;
  stw_issue_t                issue_next;
  stw_issue_t [STW_TRIP-1:1] issue_r;

  assign issue_now = issue_at(
      running_r, window_r, group_r, group_beat_r, period_count_r, period_block_r, period_slot_r
  );
  assign issue_next = issue_at(
      running_nxt,
      window_nxt,
      group_nxt,
      group_beat_nxt,
      period_count_nxt,
      period_block_nxt,
      period_slot_nxt
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_r <= '0;
    end else if (i_beat) begin
      issue_r <= {issue_r[STW_TRIP-2:1], issue_now};
    end
  end

  assign o_issue = {issue_r, issue_now};

  // ===========================================================================
  // Decode accesses and the banks they reserve
  // ===========================================================================
  // D banks fall in four classes of 32 by block parity and tile row parity.
  // A row stream takes one class, a column stream half of both classes of its
  // block parity. Tile column u is written 10 beats after the read of issue
  // u + 1, and tile column 31 one beat after the column 30 write would fall.
  // The enables leave out the beat, so that the accesses of the next beat
  // come from the same logic.
  function automatic stw_decode_t decode_at(stw_issue_t read_issue, stw_issue_t row_write_issue,
                                            stw_issue_t held_issue, stw_issue_t last_issue);
    stw_decode_t decode;
    stw_issue_t  column_issue;
    logic        held;
    logic        column_write;

    held                       = held_issue.issue && held_issue.q != '0;
    column_write               = held || (last_issue.issue && last_issue.q == '1);
    column_issue               = held ? held_issue : last_issue;

    decode.row_read.enable     = read_issue.issue && read_issue.live;
    decode.row_read.block      = read_issue.block;
    decode.row_read.index      = read_issue.q;
    decode.column_read.enable  = decode.row_read.enable && !read_issue.first;
    decode.column_read.block   = read_issue.block - 3'd1;
    decode.column_read.index   = read_issue.q;
    decode.row_write.enable    = row_write_issue.issue && row_write_issue.live;
    decode.row_write.block     = row_write_issue.block;
    decode.row_write.index     = row_write_issue.q;
    decode.column_write.enable = column_write && column_issue.live && !column_issue.first;
    decode.column_write.block  = column_issue.block - 3'd1;
    decode.column_write.index  = held ? column_issue.q - 5'd1 : 5'd31;

    decode.busy                = '0;
    if (read_issue.issue) begin
      decode.busy[read_issue.block[0]][read_issue.q[0]] = 1'b1;
      if (!read_issue.first) begin
        decode.busy[!read_issue.block[0]] = 2'b11;
      end
    end
    if (row_write_issue.issue) begin
      decode.busy[row_write_issue.block[0]][row_write_issue.q[0]] = 1'b1;
    end
    if (decode.column_write.enable) begin
      decode.busy[!column_issue.block[0]] = 2'b11;
    end
    return decode;
  endfunction

  stw_decode_t decode_now;
  stw_decode_t decode_next;
  stw_issue_t  row_write_issue;

  assign row_write_issue = o_issue[STW_ROW_WRITE];

  assign decode_now = decode_at(
      issue_now, row_write_issue, o_issue[STW_COLUMN_WRITE], o_issue[STW_COLUMN_WRITE+1]
  );
  assign decode_next = decode_at(
      issue_next, o_issue[STW_ROW_WRITE-1], o_issue[STW_COLUMN_WRITE-1], o_issue[STW_COLUMN_WRITE]
  );

  // accesses of this beat
  stw_beat_t now;

  always_comb begin
    now.row_read            = decode_now.row_read;
    now.row_read.enable     = i_beat && decode_now.row_read.enable;
    now.column_read         = decode_now.column_read;
    now.column_read.enable  = i_beat && decode_now.column_read.enable;
    now.row_write           = decode_now.row_write;
    now.row_write.enable    = i_beat && decode_now.row_write.enable;
    now.column_write        = decode_now.column_write;
    now.column_write.enable = i_beat && decode_now.column_write.enable;
  end

  // ===========================================================================
  // Arrival and egress slots
  // ===========================================================================
  // The arrival writes D when its class is free of decodes, and G in a beat
  // without an egress read. Egress reads tile row t of block n - 5 in the
  // first beat from its release at period beat 50 + 8t whose D class is free
  // of the decodes and of the arrival.
  function automatic stw_slots_t slots_at(
      logic [1:0][1:0] busy, logic hard_pending, logic [7:0] hard_row, logic sign_pending,
      logic [4:0] sign_index, logic [2:0] sign_block, logic egress_active, logic [4:0] egress_row,
      logic [5:0] egress_released, logic [2:0] egress_block, logic [2:0] egress_sign_block);
    stw_slots_t slots;
    logic hard_grant;
    logic egress_clash;
    logic egress_read;

    hard_grant = hard_pending && !busy[hard_row[5]][hard_row[0]];
    egress_clash = hard_grant && hard_row[5] == egress_block[0] && hard_row[0] == egress_row[0];
    egress_read  = egress_active && (6'(egress_row) < egress_released) &&
        !busy[egress_block[0]][egress_row[0]] && !egress_clash;

    slots.hard_write.enable = hard_grant;
    slots.hard_write.block = hard_row[7:5];
    slots.hard_write.index = hard_row[4:0];
    slots.egress_read.enable = egress_read;
    slots.egress_read.block = egress_block;
    slots.egress_read.index = egress_row;
    slots.sign_write.enable = sign_pending && !egress_read;
    slots.sign_write.block = sign_block;
    slots.sign_write.index = sign_index;
    slots.sign_read.enable = egress_read;
    slots.sign_read.block = egress_sign_block;
    slots.sign_read.index = egress_row;
    return slots;
  endfunction

  // ===========================================================================
  // Tile rows waiting for their writes
  // ===========================================================================
  // A complete tile row waits in its ring half for its D and G writes. The
  // G buffers take the blocks of the lock mod 7.
  logic             hard_pending_r;
  logic       [7:0] hard_row_r;
  logic             sign_pending_r;
  logic       [7:0] sign_row_r;
  logic       [2:0] sign_block_r;
  logic       [2:0] arrival_block_r;
  logic             hard_pending_nxt;
  logic       [7:0] hard_row_nxt;
  logic             sign_pending_nxt;
  logic       [7:0] sign_row_nxt;
  logic       [2:0] sign_block_nxt;
  logic       [2:0] arrival_block_nxt;
  stw_slots_t       slots_now;
  logic             hard_grant;
  logic             sign_grant;
  logic             egress_read;

  always_comb begin
    hard_pending_nxt  = hard_pending_r;
    sign_pending_nxt  = sign_pending_r;
    arrival_block_nxt = arrival_block_r;
    hard_row_nxt      = hard_row_r;
    sign_row_nxt      = sign_row_r;
    sign_block_nxt    = sign_block_r;
    if (i_complete) begin
      hard_pending_nxt = 1'b1;
      sign_pending_nxt = 1'b1;
      hard_row_nxt     = i_complete_row;
      sign_row_nxt     = i_complete_row;
      sign_block_nxt   = arrival_block_r;
      if (i_complete_row[4:0] == 5'd31) begin
        arrival_block_nxt = sign_block_next(arrival_block_r);
      end
    end else begin
      if (slots_now.hard_write.enable) hard_pending_nxt = 1'b0;
      if (slots_now.sign_write.enable) sign_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hard_pending_r  <= 1'b0;
      sign_pending_r  <= 1'b0;
      arrival_block_r <= '0;
    end else if (i_beat) begin
      hard_pending_r  <= hard_pending_nxt;
      sign_pending_r  <= sign_pending_nxt;
      arrival_block_r <= arrival_block_nxt;
    end
  end

  // reset with the flags, so that every lock starts from one state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hard_row_r   <= '0;
      sign_row_r   <= '0;
      sign_block_r <= '0;
    end else if (i_beat) begin
      hard_row_r   <= hard_row_nxt;
      sign_row_r   <= sign_row_nxt;
      sign_block_r <= sign_block_nxt;
    end
  end

  assign o_hard_half = hard_row_r[0];
  assign o_sign_half = sign_row_r[0];

  // ===========================================================================
  // Egress
  // ===========================================================================
  // The last rows may spill into the next period, so the release runs on
  // its own counters.
  logic       egress_active_r;
  logic [4:0] egress_row_r;
  logic [5:0] egress_released_r;
  logic [2:0] egress_pitch_r;
  logic [2:0] egress_block_r;
  logic [2:0] egress_sign_block_r;
  logic [2:0] egress_slot_r;
  logic [2:0] egress_next_slot_r;
  logic       egress_first_r;
  logic       egress_active_nxt;
  logic [4:0] egress_row_nxt;
  logic [5:0] egress_released_nxt;
  logic [2:0] egress_pitch_nxt;
  logic [2:0] egress_block_nxt;
  logic [2:0] egress_sign_block_nxt;
  logic [2:0] egress_slot_nxt;
  logic [2:0] egress_next_slot_nxt;
  logic       egress_first_nxt;
  logic       egress_start;

  assign slots_now = slots_at(
      decode_now.busy,
      hard_pending_r,
      hard_row_r,
      sign_pending_r,
      sign_row_r[4:0],
      sign_block_r,
      egress_active_r,
      egress_row_r,
      egress_released_r,
      egress_block_r,
      egress_sign_block_r
  );

  assign hard_grant = i_beat && slots_now.hard_write.enable;
  assign sign_grant = i_beat && slots_now.sign_write.enable;
  assign egress_read = i_beat && slots_now.egress_read.enable;

  assign egress_start = running_r && !arm_r &&
      period_beat_r == STW_PERIOD_BEAT_W'(STW_EGRESS_START - 1) &&
      period_count_r >= 3'(STW_EGRESS_PERIODS);

  always_comb begin
    egress_active_nxt     = egress_active_r;
    egress_row_nxt        = egress_row_r;
    egress_released_nxt   = egress_released_r;
    egress_pitch_nxt      = egress_pitch_r;
    egress_block_nxt      = egress_block_r;
    egress_sign_block_nxt = egress_sign_block_r;
    egress_slot_nxt       = egress_slot_r;
    egress_next_slot_nxt  = egress_next_slot_r;
    egress_first_nxt      = egress_first_r;
    if (egress_start) begin
      egress_active_nxt = 1'b1;
      egress_row_nxt = '0;
      egress_released_nxt = 6'd1;
      egress_pitch_nxt = '0;
      egress_block_nxt = period_block_r - 3'(STW_EGRESS_PERIODS);
      egress_sign_block_nxt = (period_count_r == 3'(STW_EGRESS_PERIODS)) ? 3'd0 :
          sign_block_next(egress_sign_block_r);
      egress_slot_nxt = slot_add(period_slot_r, 4'd1);
      egress_next_slot_nxt = slot_add(period_slot_r, 4'd2);
      egress_first_nxt = period_count_r == 3'(STW_EGRESS_PERIODS);
    end else if (egress_active_r) begin
      egress_pitch_nxt = egress_pitch_r + 3'd1;
      if (egress_pitch_r == 3'(STW_EGRESS_PITCH - 1) && egress_released_r != 6'(STW_TILES)) begin
        egress_released_nxt = egress_released_r + 6'd1;
      end
      if (slots_now.egress_read.enable) begin
        egress_row_nxt = egress_row_r + 5'd1;
        if (egress_row_r == 5'(STW_TILES - 1)) begin
          egress_active_nxt = 1'b0;
        end
      end
    end
  end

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
    end else if (i_beat) begin
      egress_active_r     <= egress_active_nxt;
      egress_row_r        <= egress_row_nxt;
      egress_released_r   <= egress_released_nxt;
      egress_pitch_r      <= egress_pitch_nxt;
      egress_block_r      <= egress_block_nxt;
      egress_sign_block_r <= egress_sign_block_nxt;
      egress_slot_r       <= egress_slot_nxt;
      egress_next_slot_r  <= egress_next_slot_nxt;
      egress_first_r      <= egress_first_nxt;
    end
  end

  always_comb begin
    now.hard_write         = slots_now.hard_write;
    now.hard_write.enable  = hard_grant;
    now.sign_write         = slots_now.sign_write;
    now.sign_write.enable  = sign_grant;
    now.egress_read        = slots_now.egress_read;
    now.egress_read.enable = egress_read;
    now.sign_read          = slots_now.sign_read;
    now.sign_read.enable   = egress_read;
  end

  assign o_egress_read      = now.egress_read;
  assign o_egress_first     = egress_first_r;
  assign o_egress_slot      = egress_slot_r;
  assign o_egress_next_slot = egress_next_slot_r;

  // ===========================================================================
  // Accesses of the next beat
  // ===========================================================================
  // The same slot logic on the next state gives every access one beat ahead,
  // so the banks can hold it in registers at their macros. The enables hold
  // for the next beat, whenever it comes.
  stw_slots_t slots_next;

  assign slots_next = slots_at(
      decode_next.busy,
      hard_pending_nxt,
      hard_row_nxt,
      sign_pending_nxt,
      sign_row_nxt[4:0],
      sign_block_nxt,
      egress_active_nxt,
      egress_row_nxt,
      egress_released_nxt,
      egress_block_nxt,
      egress_sign_block_nxt
  );

  always_comb begin
    o_next.row_read     = decode_next.row_read;
    o_next.row_write    = decode_next.row_write;
    o_next.column_read  = decode_next.column_read;
    o_next.column_write = decode_next.column_write;
    o_next.hard_write   = slots_next.hard_write;
    o_next.egress_read  = slots_next.egress_read;
    o_next.sign_write   = slots_next.sign_write;
    o_next.sign_read    = slots_next.sign_read;
  end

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
  else
    $error(
        "yf_stc_win_timing: row write of block %0d overtakes the arrival", row_write_issue.block
    );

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
      !(i_beat && egress_start) || !egress_active_r)
  else $error("yf_stc_win_timing: egress of a block starts before the last one ended");

  // a ring half is reused only after its tile row reached D and G
  a_hard_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_beat && i_complete) || !hard_pending_r || hard_grant)
  else
    $error(
        "yf_stc_win_timing: tile row %0d complete before tile row %0d reached D",
        i_complete_row,
        hard_row_r
    );

  a_sign_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_beat && i_complete) || !sign_pending_r || sign_grant)
  else
    $error(
        "yf_stc_win_timing: tile row %0d complete before tile row %0d reached G",
        i_complete_row,
        sign_row_r
    );

  // arrival and egress never share a D class
  a_hard_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(hard_grant && egress_read && hard_row_r[5] == egress_block_r[0] &&
        hard_row_r[0] == egress_row_r[0]))
  else $error("yf_stc_win_timing: arrival and egress in one D class");

  // the accesses held at the macros for a beat are the accesses of that beat
  stw_beat_t next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_r <= '0;
    end else if (i_beat) begin
      next_r <= o_next;
    end
  end

  function automatic logic same_access(stw_access_t held, stw_access_t taken);
    return held.enable == taken.enable &&
        (!taken.enable || (held.block == taken.block && held.index == taken.index));
  endfunction

  a_next_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !i_beat || (same_access(
      next_r.row_read, now.row_read
  ) && same_access(
      next_r.row_write, now.row_write
  ) && same_access(
      next_r.column_read, now.column_read
  ) && same_access(
      next_r.column_write, now.column_write
  ) && same_access(
      next_r.hard_write, now.hard_write
  ) && same_access(
      next_r.egress_read, now.egress_read
  ) && same_access(
      next_r.sign_write, now.sign_write
  ) && same_access(
      next_r.sign_read, now.sign_read
  )))
  else $error("yf_stc_win_timing: accesses held for the beat differ from its own");

`ifndef FORMAL
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {hard_grant, sign_grant, egress_read, decode_now.busy, issue_now, o_next}
  ))
  else $error("yf_stc_win_timing: unknown control");
`endif
`endif

endmodule
