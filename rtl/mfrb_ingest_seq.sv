// Ingest sequence rules and lag fill

module mfrb_ingest_seq
  import mfrb_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         ctrl_all_clear,
    input  logic        [               10:0]            ctrl_ing_lag_limit,
    input  logic        [IN_FIFO_LEVEL_W-1:0]            fifo_level,
    input  logic                                         hdr_seq_valid,
    input  logic        [         BEAM_W-1:0]            hdr_seq_beam,
    input  logic        [          SEQ_W-1:0]            hdr_seq_number,
    input  logic        [        UFLAG_W-1:0]            hdr_seq_flags,
    input  logic                                         hdr_seq_end,
    input  logic                                         hdr_seq_end_ok,
    output logic                                         seq_hdr_idle,
    output logic                                         seq_hdr_open,
    output logic                                         seq_hdr_write,
    output logic                                         seq_room_wait,
    output logic                                         seq_fifo_valid,
    output in_fifo_t                                     seq_fifo_entry,
    output logic                                         seq_fifo_commit,
    output logic                                         seq_fifo_rollback,
    output logic                                         seq_resync_valid,
    output rec_resync_t                                  seq_resync,
    output ing_event_t                                   seq_event,
    output logic        [          SEQ_W-1:0]            seq_newest,
    output logic                                         seq_newest_valid,
    output logic        [      NUM_BEAMS-1:0]            seq_started,
    output logic        [      NUM_BEAMS-1:0]            seq_lost,
    output logic        [      NUM_BEAMS-1:0]            seq_held,
    output logic        [      NUM_BEAMS-1:0][SEQ_W-1:0] seq_exp
);

  localparam logic [IN_FIFO_LEVEL_W-1:0] LEVEL_FULL = IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH);
  localparam logic [IN_FIFO_LEVEL_W-1:0] LEVEL_FILL_ROOM = IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH - NUM_BEAMS);
  localparam logic [SEQ_W-1:0] GAP_LIMIT = SEQ_W'(GAP_MAX);
  localparam logic [SEQ_W-1:0] DUP_LIMIT = SEQ_W'(0) - SEQ_W'(GAP_MAX);
  localparam logic [BEAM_W-1:0] BEAM_LAST = BEAM_W'(NUM_BEAMS - 1);
  localparam logic [1:0] SETTLE_LAST = 2'd2;

  typedef enum logic [2:0] {
    S_IDLE,
    S_DECIDE,
    S_DESC,
    S_DATA,
    S_RESCAN,
    S_SETTLE,
    S_FILL
  } state_e;

  typedef enum logic [2:0] {
    DEC_START,
    DEC_ACCEPT,
    DEC_GAP,
    DEC_RESYNC,
    DEC_DUP,
    DEC_HOLD
  } decision_e;

  typedef enum logic [2:0] {
    SCAN_LOAD,
    SCAN_DIFF,
    SCAN_PICK,
    SCAN_LESS,
    SCAN_DONE
  } scan_e;

  state_e                               state_q;
  state_e                               state_next;
  logic                                 state_enable;

  // Per-beam state
  logic      [NUM_BEAMS-1:0]            started_q;
  logic      [NUM_BEAMS-1:0]            held_q;
  logic      [NUM_BEAMS-1:0]            lost_q;
  logic      [NUM_BEAMS-1:0][SEQ_W-1:0] exp_q;
  logic      [NUM_BEAMS-1:0][SEQ_W-1:0] held_next_q;
  logic      [NUM_BEAMS-1:0][GAP_W-1:0] fill_q;
  logic      [    SEQ_W-1:0]            newest_q;
  logic                                 newest_valid_q;

  // Decision pipeline
  logic                                 p1_valid_q;
  logic      [   BEAM_W-1:0]            p1_beam_q;
  logic      [    SEQ_W-1:0]            p1_seq_q;
  logic      [  UFLAG_W-1:0]            p1_flags_q;
  logic                                 p1_started_q;
  logic      [    SEQ_W-1:0]            p1_exp_q;
  logic                                 p1_held_q;
  logic      [    SEQ_W-1:0]            p1_held_next_q;
  logic      [    SEQ_W-1:0]            p1_newest_q;
  logic                                 p1_newest_valid_q;

  logic                                 p2_valid_q;
  logic      [   BEAM_W-1:0]            p2_beam_q;
  logic      [    SEQ_W-1:0]            p2_seq_q;
  logic      [  UFLAG_W-1:0]            p2_flags_q;
  logic                                 p2_started_q;
  logic      [    SEQ_W-1:0]            p2_exp_q;
  logic      [    SEQ_W-1:0]            p2_diff_q;
  logic      [    SEQ_W-1:0]            p2_seq_next_q;
  logic      [    SEQ_W-1:0]            p2_newer_diff_q;
  logic                                 p2_held_match_q;
  logic                                 p2_newest_valid_q;

  decision_e                            p3_kind_q;
  logic      [   BEAM_W-1:0]            p3_beam_q;
  logic      [    SEQ_W-1:0]            p3_seq_q;
  logic      [    SEQ_W-1:0]            p3_seq_next_q;
  logic      [    SEQ_W-1:0]            p3_exp_q;
  logic      [    GAP_W-1:0]            p3_gap_q;
  logic      [  UFLAG_W-1:0]            p3_flags_q;
  logic                                 p3_newer_q;
  logic                                 p3_backward_q;
  logic                                 p3_accept_q;
  logic                                 desc_first_q;
  logic                                 desc_data_q;

  decision_e                            kind_s2;
  logic                                 gap_s2;
  logic                                 dup_s2;
  logic                                 newer_s2;
  logic                                 accept_s2;

  // Descriptors and packet end
  logic                                 fifo_room;
  logic                                 desc_first_write;
  logic                                 desc_data_write;
  logic                                 p3_flagged;
  fe_desc_t                             desc_first;
  fe_desc_t                             desc_data;
  logic                                 packet_end;
  logic                                 packet_commit;
  logic                                 packet_accept;

  // Settle and lag fill
  logic      [          1:0]            settle_q;
  logic      [NUM_BEAMS-1:0]            due_s3;
  logic      [NUM_BEAMS-1:0][GAP_W-1:0] amount_s3;
  logic      [NUM_BEAMS-1:0]            lose_s3;
  logic      [NUM_BEAMS-1:0]            candidates;
  logic      [NUM_BEAMS-1:0]            done_q;
  logic                                 pick_valid;
  logic      [   BEAM_W-1:0]            pick_beam;
  logic      [    GAP_W-1:0]            pick_amount;
  logic                                 pick_lose;
  logic                                 fill_busy;
  logic                                 fill_finished;

  logic                                 f1_valid_q;
  logic      [   BEAM_W-1:0]            f1_beam_q;
  logic      [    GAP_W-1:0]            f1_amount_q;
  logic                                 f1_lose_q;
  logic                                 f2_valid_q;
  logic      [   BEAM_W-1:0]            f2_beam_q;
  logic      [    GAP_W-1:0]            f2_amount_q;
  logic                                 f2_lose_q;
  logic      [    SEQ_W-1:0]            f2_exp_q;
  logic      [    GAP_W-1:0]            f2_fill_q;
  logic                                 f3_valid_q;
  logic      [   BEAM_W-1:0]            f3_beam_q;
  logic      [    GAP_W-1:0]            f3_amount_q;
  logic                                 f3_lose_q;
  logic      [    SEQ_W-1:0]            f3_exp_old_q;
  logic      [    SEQ_W-1:0]            f3_exp_new_q;
  logic      [    GAP_W-1:0]            f3_fill_new_q;
  fe_desc_t                             desc_fill;

  // Newest position scan
  scan_e                                scan_step_q;
  logic      [   BEAM_W-1:0]            scan_beam_q;
  logic      [   BEAM_W-1:0]            scan_ahead;
  logic      [    SEQ_W-1:0]            scan_cand_q;
  logic                                 scan_cand_started_q;
  logic      [    SEQ_W-1:0]            scan_ahead_q;
  logic                                 scan_ahead_started_q;
  logic      [    SEQ_W-1:0]            scan_diff_q;
  logic      [    SEQ_W-1:0]            scan_acc_q;
  logic                                 scan_acc_valid_q;
  logic                                 scan_enable;
  logic                                 scan_take;
  logic                                 scan_finished;

  // Step the controller
  assign fifo_room = fifo_level != LEVEL_FULL;
  assign packet_end = (state_q == S_DATA) && hdr_seq_end;
  assign packet_commit = packet_end && hdr_seq_end_ok;
  assign packet_accept = packet_commit && p3_accept_q;
  assign scan_finished = (state_q == S_RESCAN) && (scan_step_q == SCAN_DONE);

  always_comb begin
    state_next = state_q;
    case (state_q)
      S_IDLE: begin
        if (hdr_seq_valid) begin
          state_next = S_DECIDE;
        end
      end
      S_DECIDE: begin
        if (p2_valid_q) begin
          state_next = S_DESC;
        end
      end
      S_DESC: begin
        if (seq_hdr_open) begin
          state_next = S_DATA;
        end
      end
      S_DATA: begin
        if (packet_accept) begin
          state_next = ((p3_kind_q == DEC_RESYNC) && p3_backward_q) ? S_RESCAN : S_SETTLE;
        end else if (packet_end) begin
          state_next = S_IDLE;
        end
      end
      S_RESCAN: begin
        if (scan_finished) begin
          state_next = S_SETTLE;
        end
      end
      // Start filling only with room for one entry per beam, so the fill
      // pipeline never has to stall
      S_SETTLE: begin
        if ((settle_q == SETTLE_LAST) && (fifo_level <= LEVEL_FILL_ROOM)) begin
          state_next = S_FILL;
        end
      end
      default: begin
        if (fill_finished) begin
          state_next = S_IDLE;
        end
      end
    endcase
  end

  assign state_enable = ctrl_all_clear || (state_next != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (state_enable) begin
      state_q <= ctrl_all_clear ? S_IDLE : state_next;
    end
  end

  assign seq_hdr_idle = state_q == S_IDLE;

  // Look up the beam of the header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (hdr_seq_valid || p1_valid_q || ctrl_all_clear) begin
      p1_valid_q <= hdr_seq_valid && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_seq_valid) begin
      p1_beam_q <= hdr_seq_beam;
      p1_seq_q <= hdr_seq_number;
      p1_flags_q <= hdr_seq_flags;
      p1_started_q <= started_q[hdr_seq_beam];
      p1_exp_q <= exp_q[hdr_seq_beam];
      p1_held_q <= held_q[hdr_seq_beam];
      p1_held_next_q <= held_next_q[hdr_seq_beam];
      p1_newest_q <= newest_q;
      p1_newest_valid_q <= newest_valid_q;
    end
  end

  // Subtract the expected and newest positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else if (p1_valid_q || p2_valid_q || ctrl_all_clear) begin
      p2_valid_q <= p1_valid_q && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_beam_q <= p1_beam_q;
      p2_seq_q <= p1_seq_q;
      p2_flags_q <= p1_flags_q;
      p2_started_q <= p1_started_q;
      p2_exp_q <= p1_exp_q;
      p2_diff_q <= p1_seq_q - p1_exp_q;
      p2_seq_next_q <= p1_seq_q + 1'b1;
      p2_newer_diff_q <= p1_seq_q - p1_newest_q;
      p2_held_match_q <= p1_held_q && (p1_seq_q == p1_held_next_q);
      p2_newest_valid_q <= p1_newest_valid_q;
    end
  end

  // Classify the sequence number
  assign gap_s2   = (p2_diff_q != '0) && (p2_diff_q <= GAP_LIMIT);
  assign dup_s2   = p2_diff_q >= DUP_LIMIT;
  assign newer_s2 = !p2_newest_valid_q || (!p2_newer_diff_q[SEQ_W-1] && (p2_newer_diff_q != '0));

  always_comb begin
    if (!p2_started_q) begin
      kind_s2 = DEC_START;
    end else if (p2_diff_q == '0) begin
      kind_s2 = DEC_ACCEPT;
    end else if (gap_s2) begin
      kind_s2 = DEC_GAP;
    end else if (dup_s2) begin
      kind_s2 = DEC_DUP;
    end else if (p2_held_match_q) begin
      kind_s2 = DEC_RESYNC;
    end else begin
      kind_s2 = DEC_HOLD;
    end
  end

  assign accept_s2 = (kind_s2 != DEC_DUP) && (kind_s2 != DEC_HOLD);

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_kind_q <= kind_s2;
      p3_beam_q <= p2_beam_q;
      p3_seq_q <= p2_seq_q;
      p3_seq_next_q <= p2_seq_next_q;
      p3_exp_q <= p2_exp_q;
      p3_gap_q <= p2_diff_q[GAP_W-1:0];
      p3_flags_q <= p2_flags_q;
      p3_newer_q <= newer_s2;
      p3_backward_q <= p2_diff_q[SEQ_W-1];
      p3_accept_q <= accept_s2;
    end
  end

  // Queue the descriptors ahead of the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_first_q <= 1'b0;
      desc_data_q  <= 1'b0;
    end else if (p2_valid_q || desc_first_write || desc_data_write || ctrl_all_clear) begin
      if (ctrl_all_clear) begin
        desc_first_q <= 1'b0;
        desc_data_q  <= 1'b0;
      end else if (p2_valid_q) begin
        desc_first_q <= (kind_s2 == DEC_START) || (kind_s2 == DEC_RESYNC) || (kind_s2 == DEC_GAP);
        desc_data_q  <= accept_s2;
      end else begin
        desc_first_q <= desc_first_q && !desc_first_write;
        desc_data_q  <= desc_data_q && !desc_data_write;
      end
    end
  end

  assign desc_first_write = (state_q == S_DESC) && desc_first_q && fifo_room;
  assign desc_data_write = (state_q == S_DESC) && !desc_first_q && desc_data_q && fifo_room;
  assign p3_flagged = p3_flags_q[UFLAG_BAD];

  always_comb begin
    desc_first = '0;
    desc_first.beam = p3_beam_q;
    if (p3_kind_q == DEC_GAP) begin
      desc_first.kind  = FE_GAP;
      desc_first.seq   = p3_exp_q;
      desc_first.count = p3_gap_q;
    end else begin
      desc_first.kind = FE_RESYNC;
      desc_first.seq  = p3_seq_q;
    end

    desc_data = '0;
    desc_data.kind = p3_flagged ? FE_GAP : FE_SPECTRUM;
    desc_data.beam = p3_beam_q;
    desc_data.seq = p3_seq_q;
    desc_data.count = GAP_W'(1);
    desc_data.flags = p3_flags_q;
  end

  // Open the data phase after the last descriptor
  assign seq_hdr_open  = (state_q == S_DESC) && !desc_first_q && (!desc_data_q || desc_data_write);
  assign seq_hdr_write = p3_accept_q && !p3_flagged;

  // Write one descriptor a cycle
  always_comb begin
    seq_fifo_valid = 1'b0;
    seq_fifo_entry = '0;
    seq_fifo_entry.is_desc = 1'b1;
    seq_fifo_entry.last = 1'b1;
    if (desc_first_write) begin
      seq_fifo_valid = 1'b1;
      seq_fifo_entry.data = IN_DATA_W'(desc_first);
    end else if (desc_data_write) begin
      seq_fifo_valid = 1'b1;
      seq_fifo_entry.last = p3_flagged;
      seq_fifo_entry.data = IN_DATA_W'(desc_data);
    end else if (f3_valid_q) begin
      seq_fifo_valid = 1'b1;
      seq_fifo_entry.data = IN_DATA_W'(desc_fill);
    end
  end

  assign seq_fifo_commit   = packet_commit || f3_valid_q;
  assign seq_fifo_rollback = packet_end && !hdr_seq_end_ok;

  // Report the packet outcome
  always_comb begin
    seq_event = '0;
    if (packet_commit) begin
      seq_event.dup = p3_kind_q == DEC_DUP;
      seq_event.jump = p3_kind_q == DEC_HOLD;
      seq_event.resync = p3_kind_q == DEC_RESYNC;
      seq_event.gap_samples = (p3_kind_q == DEC_GAP) ? p3_gap_q : '0;
      seq_event.flagged = p3_accept_q && p3_flagged;
      seq_event.spectrum = p3_accept_q && !p3_flagged;
    end
    if (f3_valid_q) begin
      seq_event.lag_samples = f3_amount_q;
      seq_event.beam_lost   = f3_lose_q;
    end
  end

  // Hand on the resync record
  assign seq_resync_valid = packet_commit && ((p3_kind_q == DEC_START) || (p3_kind_q == DEC_RESYNC));

  always_comb begin
    seq_resync = '0;
    seq_resync.head.kind = REC_RESYNC;
    seq_resync.head.beam = 8'(p3_beam_q);
    seq_resync.head.seq = p3_seq_q;
    if (p3_kind_q == DEC_RESYNC) begin
      seq_resync.reason   = RESYNC_JUMP;
      seq_resync.prev_seq = p3_exp_q;
    end else begin
      seq_resync.reason = RESYNC_START;
    end
  end

  // Update the beam at the end of its packet or fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      held_q <= '0;
      lost_q <= '0;
      exp_q <= '0;
      held_next_q <= '0;
      fill_q <= '0;
    end else if (ctrl_all_clear || packet_commit || f3_valid_q) begin
      if (ctrl_all_clear) begin
        started_q <= '0;
        held_q <= '0;
        lost_q <= '0;
        exp_q <= '0;
        held_next_q <= '0;
        fill_q <= '0;
      end else if (packet_commit) begin
        held_q[p3_beam_q] <= p3_kind_q == DEC_HOLD;
        if (p3_kind_q == DEC_HOLD) begin
          held_next_q[p3_beam_q] <= p3_seq_next_q;
        end
        if (p3_accept_q) begin
          started_q[p3_beam_q] <= 1'b1;
          lost_q[p3_beam_q] <= 1'b0;
          exp_q[p3_beam_q] <= p3_seq_next_q;
          fill_q[p3_beam_q] <= '0;
        end
      end else begin
        exp_q[f3_beam_q]  <= f3_exp_new_q;
        fill_q[f3_beam_q] <= f3_fill_new_q;
        if (f3_lose_q) begin
          lost_q[f3_beam_q] <= 1'b1;
        end
      end
    end
  end

  // Track the newest position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
      newest_valid_q <= 1'b0;
    end else if (ctrl_all_clear || (packet_accept && p3_newer_q) || scan_finished) begin
      if (ctrl_all_clear) begin
        newest_q <= '0;
        newest_valid_q <= 1'b0;
      end else if (scan_finished) begin
        newest_q <= scan_diff_q;
        newest_valid_q <= scan_acc_valid_q;
      end else begin
        newest_q <= p3_seq_q;
        newest_valid_q <= 1'b1;
      end
    end
  end

  // Rescan the newest position after a beam moved back
  // Each beam takes two cycles, because the running maximum feeds its own
  // 48-bit compare. The next beam is read during the compare.
  assign scan_ahead = (scan_beam_q == BEAM_LAST) ? '0 : scan_beam_q + 1'b1;
  assign scan_take = scan_cand_started_q &&
                     (!scan_acc_valid_q || (!scan_diff_q[SEQ_W-1] && (scan_diff_q != '0)));
  assign scan_enable = ctrl_all_clear || packet_accept || (state_q == S_RESCAN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_step_q <= SCAN_LOAD;
      scan_beam_q <= '0;
      scan_acc_valid_q <= 1'b0;
    end else if (scan_enable) begin
      if (ctrl_all_clear || packet_accept) begin
        scan_step_q <= SCAN_LOAD;
        scan_beam_q <= '0;
        scan_acc_valid_q <= 1'b0;
      end else begin
        case (scan_step_q)
          SCAN_LOAD: scan_step_q <= SCAN_DIFF;
          SCAN_DIFF: scan_step_q <= SCAN_PICK;
          SCAN_PICK: begin
            scan_step_q <= (scan_beam_q == BEAM_LAST) ? SCAN_LESS : SCAN_DIFF;
            scan_beam_q <= scan_ahead;
            if (scan_take) begin
              scan_acc_valid_q <= 1'b1;
            end
          end
          SCAN_LESS: scan_step_q <= SCAN_DONE;
          default:   scan_step_q <= SCAN_LOAD;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_RESCAN) begin
      case (scan_step_q)
        SCAN_LOAD: begin
          scan_cand_q <= exp_q[scan_beam_q];
          scan_cand_started_q <= started_q[scan_beam_q];
        end
        SCAN_DIFF: begin
          scan_diff_q <= scan_cand_q - scan_acc_q;
          scan_ahead_q <= exp_q[scan_ahead];
          scan_ahead_started_q <= started_q[scan_ahead];
        end
        SCAN_PICK: begin
          if (scan_take) begin
            scan_acc_q <= scan_cand_q;
          end
          scan_cand_q <= scan_ahead_q;
          scan_cand_started_q <= scan_ahead_started_q;
        end
        SCAN_LESS: scan_diff_q <= scan_acc_q - 1'b1;
        default:   ;
      endcase
    end
  end

  // Wait for the lag pipeline to see the new positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if ((state_q == S_SETTLE) || (settle_q != '0)) begin
      if (state_q != S_SETTLE) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_LAST) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  mfrb_ingest_lag u_lag (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_lag_enable    (newest_valid_q),
      .seq_lag_newest    (newest_q),
      .ctrl_ing_lag_limit(ctrl_ing_lag_limit),
      .seq_lag_started   (started_q),
      .seq_lag_exp       (exp_q),
      .seq_lag_fill      (fill_q),
      .lag_seq_due_s3    (due_s3),
      .lag_seq_amount_s3 (amount_s3),
      .lag_seq_lose_s3   (lose_s3)
  );

  // Pick the lowest beam still due in this check
  assign candidates = (state_q == S_FILL) ? (due_s3 & ~done_q) : '0;

  always_comb begin
    pick_valid  = 1'b0;
    pick_beam   = '0;
    pick_amount = '0;
    pick_lose   = 1'b0;
    for (int beam = NUM_BEAMS - 1; beam >= 0; beam--) begin
      if (candidates[beam]) begin
        pick_valid  = 1'b1;
        pick_beam   = BEAM_W'(beam);
        pick_amount = amount_s3[beam];
        pick_lose   = lose_s3[beam];
      end
    end
  end

  assign fill_busy = f1_valid_q || f2_valid_q || f3_valid_q;
  assign fill_finished = (state_q == S_FILL) && !pick_valid && !fill_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (pick_valid || fill_finished || ctrl_all_clear) begin
      if (pick_valid && !ctrl_all_clear) begin
        done_q[pick_beam] <= 1'b1;
      end else begin
        done_q <= '0;
      end
    end
  end

  // Run the fill pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else if (pick_valid || fill_busy || ctrl_all_clear) begin
      f1_valid_q <= pick_valid && !ctrl_all_clear;
      f2_valid_q <= f1_valid_q && !ctrl_all_clear;
      f3_valid_q <= f2_valid_q && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      f1_beam_q   <= pick_beam;
      f1_amount_q <= pick_amount;
      f1_lose_q   <= pick_lose;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid_q) begin
      f2_beam_q <= f1_beam_q;
      f2_amount_q <= f1_amount_q;
      f2_lose_q <= f1_lose_q;
      f2_exp_q <= exp_q[f1_beam_q];
      f2_fill_q <= fill_q[f1_beam_q];
    end
  end

  always_ff @(posedge clk) begin
    if (f2_valid_q) begin
      f3_beam_q <= f2_beam_q;
      f3_amount_q <= f2_amount_q;
      f3_lose_q <= f2_lose_q;
      f3_exp_old_q <= f2_exp_q;
      f3_exp_new_q <= f2_exp_q + SEQ_W'(f2_amount_q);
      f3_fill_new_q <= f2_fill_q + f2_amount_q;
    end
  end

  always_comb begin
    desc_fill = '0;
    desc_fill.kind = FE_GAP;
    desc_fill.beam = f3_beam_q;
    desc_fill.seq = f3_exp_old_q;
    desc_fill.count = f3_amount_q;
  end

  // Report a wait for FIFO room
  assign seq_room_wait = ((state_q == S_DESC) && (desc_first_q || desc_data_q) && !fifo_room) ||
                         ((state_q == S_SETTLE) && (settle_q == SETTLE_LAST) &&
                          (fifo_level > LEVEL_FILL_ROOM));

  // Show the state to control
  assign seq_newest = newest_q;
  assign seq_newest_valid = newest_valid_q;
  assign seq_started = started_q;
  assign seq_lost = lost_q;
  assign seq_held = held_q;
  assign seq_exp = exp_q;

endmodule
