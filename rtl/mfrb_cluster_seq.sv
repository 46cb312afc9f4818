// Cluster decisions, closing and release

module mfrb_cluster_seq
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                                                      clk,
  input  logic                                                      rst_n,
  input  logic                                                      ctrl_all_clear,
  input  logic           [      NUM_BEAMS-1:0]                      rw_clu_generation,
  input  logic                                                      fdmt_clu_issue,
  input  logic           [         BEAM_W-1:0]                      fdmt_clu_issue_beam,
  input  logic                                                      s1_valid,
  input  clu_item_t                                                 s1_item,
  input  logic                                                      s2_valid,
  input  logic                                                      s2_move,
  input  logic                                                      s2_is_det,
  input  logic                                                      s3_valid,
  input  clu_item_t                                                 s3_item,
  input  logic           [CLUSTER_ENTRIES-1:0]                      s3_friend,
  input  logic           [CLUSTER_ENTRIES-1:0]                      s3_place,
  input  logic                                                      s3_merge,
  input  logic                                                      s3_full,
  input  logic                                                      s3_late,
  input  clu_entry_t     [CLUSTER_ENTRIES-1:0]                      table_entry,
  input  logic           [CLUSTER_ENTRIES-1:0]                      table_valid,
  input  logic           [CLUSTER_ENTRIES-1:0]                      table_better,
  input  logic           [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] table_earlier,
  output clu_op_e                                                   op,
  output clu_step_t      [ CLUSTER_GROUPS-1:0]                      op_step,
  output logic           [CLUSTER_ENTRIES-1:0]                      op_target,
  output logic           [CLUSTER_ENTRIES-1:0]                      op_source,
  output logic           [CLUSTER_ENTRIES-1:0]                      op_place,
  output clu_entry_t                                                op_fold_entry,
  output logic                                                      op_fold_first,
  output logic                                                      op_fold_last,
  output logic                                                      op_fold_peak,
  output logic           [CLUSTER_ENTRIES-1:0]                      op_close,
  output logic           [CLUSTER_ENTRIES-1:0]                      op_window,
  output logic           [CLUSTER_ENTRIES-1:0]                      load_valid,
  input  logic                                                      load_strobe,
  input  logic           [CLUSTER_ENTRIES-1:0]                      load_target,
  input  logic                                                      load_done,
  output logic                                                      ram_re,
  output logic           [         BEAM_W-1:0]                      ram_raddr,
  output logic                                                      ram_we,
  output logic           [         BEAM_W-1:0]                      ram_waddr,
  output logic                                                      floor_valid,
  output logic           [          SEQ_W-1:0]                      floor_seq,
  output logic                                                      seq_idle,
  output logic                                                      s3_done,
  output logic                                                      s1_started,
  output clu_fwd_t                                                  fwd,
  output logic                                                      clu_cq_cand_valid,
  output rec_candidate_t                                            clu_cq_cand,
  output logic                                                      clu_cq_trig_valid,
  output cut_req_t                                                  clu_cq_trig,
  output clu_blk_t                                                  clu_cq_cand_blk,
  output clu_blk_t                                                  clu_cq_trig_blk,
  output logic                                                      clu_cq_beam_clear,
  output logic           [         BEAM_W-1:0]                      clu_cq_clear_beam,
  output logic                                                      clu_ctrl_evict,
  output logic                                                      clu_ctrl_late_drop
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_START_SWAP,
    S_START_LOAD,
    S_START_KEY,
    S_FLUSH_CLOSE,
    S_FLUSH_RESTART,
    S_START_DONE,
    S_END_MARK,
    S_END_LIMIT,
    S_END_COMPARE,
    S_END_CLOSE,
    S_TRIGGER_PICK,
    S_TRIGGER,
    S_RELEASE_PICK,
    S_RELEASE,
    S_EVICT_PICK,
    S_EVICT_TRIGGER,
    S_EVICT_LEAVE,
    S_EVICT_FLOOR,
    S_EVICT_START,
    S_MERGE_PICK,
    S_MERGE_READ,
    S_MERGE_COMPARE,
    S_MERGE_APPLY,
    S_DONE
  } state_e;

  typedef enum logic [1:0] {
    AFTER_FLUSH,
    AFTER_END,
    AFTER_EVICT
  } after_e;

  localparam logic [7:0] FLAG_EVICTED = 8'h01;
  localparam logic [7:0] FLAG_TRIGGERED = 8'h02;
  localparam logic [7:0] FLAG_WINDOW = 8'h04;

  state_e                               state_next;
  clu_step_t                            step_next;
  clu_step_t                            step;
  logic                                 is_det;
  logic           [CLUSTER_ENTRIES-1:0] friend_rest;
  logic           [CLUSTER_ENTRIES-1:0] free_low;
  logic           [CLUSTER_ENTRIES-1:0] release_pick;
  logic           [CLUSTER_ENTRIES-1:0] pick_next;
  clu_entry_t                           picked_entry;
  clu_entry_t                           victim_entry;
  logic                                 emit_trigger;
  logic                                 emit_candidate;
  clu_entry_t                           emit_entry;
  logic                                 emit_evicted;
  logic                                 emit_restart;
  logic                                 floor_write;
  logic                                 floor_clear;
  logic           [          SEQ_W-1:0] floor_next;
  logic                                 late_drop;
  logic                                 evict;
  logic                                 start_latch;
  logic                                 fields_unused;
  logic                                 resident_hit;
  logic                                 resident_valid;
  logic                                 time_back;

  state_e                               state_q;
  logic                                 idle_q;
  clu_step_t      [ CLUSTER_GROUPS:0]   step_q;
  logic                                 place_go_q;
  logic                                 start_go_q;
  after_e                               after_q;
  logic           [CLUSTER_ENTRIES-1:0] target_q;
  logic           [CLUSTER_ENTRIES-1:0] pick_q;
  logic                                 pick_closed_q;
  logic                                 victim_owed_q;
  logic           [CLUSTER_ENTRIES-1:0] start_place_q;
  logic           [CLUSTER_ENTRIES-1:0] mask_q;
  logic           [CLUSTER_ENTRIES-1:0] source_q;
  clu_entry_t                           fold_entry_q;
  clu_entry_t                           fold_into_q;
  logic                                 fold_source_earlier_q;
  logic                                 fold_target_earlier_q;
  logic                                 fold_first_q;
  logic                                 fold_last_q;
  logic                                 fold_peak_q;
  logic           [          SEQ_W-1:0] mark_q;
  logic           [          SEQ_W-1:0] mark_link_q;
  logic           [          SEQ_W-1:0] mark_window_q;
  logic           [CLUSTER_ENTRIES-1:0] close_link_q;
  logic           [CLUSTER_ENTRIES-1:0] close_window_q;
  logic           [CLUSTER_ENTRIES-1:0] past_peak_q;
  logic                                 late_q;
  logic           [         BEAM_W-1:0] beam_q;
  logic           [          SEQ_W-1:0] block_end_q;
  logic           [         PASS_W-1:0] pass_q;
  logic                                 first_q;
  logic           [  EPOCH_COUNT_W-1:0] epoch_count;
  logic                                 old_epoch;
  blk_cfg_t                             cfg_q;
  logic                                 cand_valid_q;
  rec_candidate_t                       cand_q;
  logic                                 trig_valid_q;
  cut_req_t                             trig_q;
  logic                                 restart_q;
  clu_blk_t                             blk_q;
  logic                                 evict_q;
  logic                                 late_drop_q;

  // Lowest set bit
  function automatic logic [CLUSTER_ENTRIES-1:0] lowest(logic [CLUSTER_ENTRIES-1:0] bits);
    logic [CLUSTER_ENTRIES-1:0] low;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      low[index] = bits[index] && ((bits & ((CLUSTER_ENTRIES'(1) << index) - 1'b1)) == '0);
    end
    return low;
  endfunction

  // Entry of a one-hot index
  function automatic clu_entry_t pick_entry(clu_entry_t [CLUSTER_ENTRIES-1:0] entries,
                                            logic [CLUSTER_ENTRIES-1:0] onehot);
    clu_entry_t picked;
    picked = '0;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (onehot[index]) begin
        picked = picked | entries[index];
      end
    end
    return picked;
  endfunction

  // Earliest peak of a set, the lower index on a tie
  function automatic logic [CLUSTER_ENTRIES-1:0] earliest(
      logic [CLUSTER_ENTRIES-1:0] set, logic [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] earlier);
    logic [CLUSTER_ENTRIES-1:0] pick;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      pick[index] = set[index];
      for (int unsigned other = 0; other < CLUSTER_ENTRIES; other++) begin
        if (other != index && set[other]) begin
          if (other < index) begin
            pick[index] = pick[index] && earlier[index][other];
          end else begin
            pick[index] = pick[index] && !earlier[other][index];
          end
        end
      end
    end
    return pick;
  endfunction

  // Records and compares use some fields of the wide structs only
  assign fields_unused = (^s1_item) ^ (^s3_item) ^ (^emit_entry) ^ (^fold_into_q) ^ (^cfg_q);

  // Classify the decided detection
  assign is_det = s3_valid && !s3_item.det.block_end;

  // Keep the further friends for the merge
  assign friend_rest = s3_friend & ~s3_place;
  assign free_low = lowest(~table_valid);

  // Pick the earliest peak of the table, and of what a run leaves
  assign release_pick = earliest(table_valid, table_earlier);
  assign pick_next = earliest(
      (state_q == S_TRIGGER ? mask_q : table_valid) & ~pick_q, table_earlier
  );
  assign picked_entry = pick_entry(table_entry, pick_q);
  assign victim_entry = pick_entry(table_entry, target_q);

  // Tell the compare stages what the table write of this cycle changes
  always_comb begin
    fwd = '0;
    if (place_go_q && !s3_late) begin
      fwd.place = s3_place;
    end else if (start_go_q) begin
      fwd.place = start_place_q;
    end
    fwd.start = fwd.place & ~table_valid;
    fwd.peak  = fwd.place & (~table_valid | table_better);
    if (step.merge_apply) begin
      fwd.fold_target = op_target;
      fwd.fold_source = op_source;
      fwd.fold_first  = op_fold_first;
      fwd.fold_last   = op_fold_last;
      fwd.fold_peak   = op_fold_peak;
    end
  end

  // Step through the block start, block end and slow detections
  always_comb begin
    state_next = state_q;
    ram_re = 1'b0;
    ram_we = 1'b0;
    s3_done = 1'b0;
    start_latch = 1'b0;
    emit_trigger = 1'b0;
    emit_candidate = 1'b0;
    emit_entry = picked_entry;
    emit_evicted = 1'b0;
    emit_restart = 1'b0;
    floor_write = 1'b0;
    floor_clear = 1'b0;
    floor_next = picked_entry.peak_time;
    late_drop = 1'b0;
    evict = 1'b0;
    s1_started = 1'b0;

    case (state_q)
      // Decide the detection from its registered friends and placement
      S_IDLE: begin
        if (is_det) begin
          if (s3_late) begin
            late_drop = 1'b1;
            s3_done   = 1'b1;
          end else begin
            if (s3_merge) begin
              state_next = S_MERGE_PICK;
            end else if (!s3_full) begin
              s3_done = 1'b1;
            end else begin
              state_next = S_EVICT_PICK;
            end
          end
        end else if (s3_valid) begin
          state_next = S_END_MARK;
        end else if (!s2_valid && s1_valid && s1_item.block_start) begin
          start_latch = 1'b1;
          state_next  = S_START_SWAP;
        end
      end

      // Bring in the table of the block's beam, one entry a cycle
      S_START_SWAP: begin
        if (resident_hit) begin
          state_next = S_START_KEY;
        end else begin
          ram_re = 1'b1;
          ram_we = resident_valid;
          state_next = S_START_LOAD;
        end
      end
      S_START_LOAD: begin
        if (load_done) begin
          state_next = S_START_KEY;
        end
      end
      S_START_KEY: begin
        state_next = first_q ? S_FLUSH_CLOSE : S_START_DONE;
      end

      // Flush the beam before a block with the first flag
      S_FLUSH_CLOSE: begin
        state_next = S_TRIGGER_PICK;
      end
      S_FLUSH_RESTART: begin
        if (time_back) begin
          floor_clear  = 1'b1;
          emit_restart = 1'b1;
        end
        state_next = S_START_DONE;
      end
      S_START_DONE: begin
        s1_started = 1'b1;
        state_next = S_IDLE;
      end

      // Close the clusters the block's watermark has passed
      S_END_MARK: begin
        state_next = S_END_LIMIT;
      end
      S_END_LIMIT: begin
        state_next = S_END_COMPARE;
      end
      S_END_COMPARE: begin
        state_next = S_END_CLOSE;
      end
      S_END_CLOSE: begin
        state_next = S_TRIGGER_PICK;
      end

      // Raise the owed triggers in peak order, picked a cycle ahead
      S_TRIGGER_PICK: begin
        state_next = S_TRIGGER;
      end
      S_TRIGGER: begin
        if (pick_q == '0) begin
          state_next = S_RELEASE_PICK;
        end else begin
          emit_trigger = 1'b1;
        end
      end

      // Release closed clusters from the earliest peak on
      S_RELEASE_PICK: begin
        state_next = S_RELEASE;
      end
      S_RELEASE: begin
        if (pick_closed_q) begin
          emit_candidate = 1'b1;
          floor_write = 1'b1;
        end else begin
          case (after_q)
            AFTER_FLUSH: state_next = S_FLUSH_RESTART;
            AFTER_EVICT: state_next = S_EVICT_FLOOR;
            default:     state_next = S_DONE;
          endcase
        end
      end

      // Evict the earliest peak from a full table
      S_EVICT_PICK: begin
        state_next = S_EVICT_TRIGGER;
      end
      S_EVICT_TRIGGER: begin
        if (victim_owed_q) begin
          emit_trigger = 1'b1;
          emit_entry = victim_entry;
        end
        state_next = S_EVICT_LEAVE;
      end
      S_EVICT_LEAVE: begin
        emit_candidate = 1'b1;
        emit_entry = victim_entry;
        emit_evicted = 1'b1;
        floor_write = 1'b1;
        floor_next = victim_entry.peak_time;
        evict = 1'b1;
        state_next = S_RELEASE_PICK;
      end
      S_EVICT_FLOOR: begin
        state_next = S_EVICT_START;
      end
      S_EVICT_START: begin
        if (late_q) begin
          late_drop = 1'b1;
        end
        state_next = S_DONE;
      end

      // Fold the other friends into the lowest one
      S_MERGE_PICK: begin
        state_next = S_MERGE_READ;
      end
      S_MERGE_READ: begin
        state_next = S_MERGE_COMPARE;
      end
      S_MERGE_COMPARE: begin
        state_next = S_MERGE_APPLY;
      end
      S_MERGE_APPLY: begin
        state_next = ((mask_q & ~source_q) != '0) ? S_MERGE_PICK : S_DONE;
      end

      S_DONE: begin
        s3_done = 1'b1;
        state_next = S_IDLE;
      end

      default: state_next = S_IDLE;
    endcase

    if (ctrl_all_clear) begin
      state_next = S_IDLE;
    end
  end

  // Flag the table steps of the next cycle, one registered copy for each
  // group of entries and one for the decode below. The copies are kept,
  // because synthesis merges flops with equal inputs and would bring back
  // one decode driving the enables of the whole table.
  always_comb begin
    step_next = '0;
    step_next.start_load = state_next == S_START_LOAD;
    step_next.flush_close = state_next == S_FLUSH_CLOSE;
    step_next.end_close = state_next == S_END_CLOSE;
    step_next.trigger = state_next == S_TRIGGER;
    step_next.evict_trigger = state_next == S_EVICT_TRIGGER;
    step_next.release_closed = state_next == S_RELEASE;
    step_next.evict_leave = state_next == S_EVICT_LEAVE;
    step_next.merge_apply = state_next == S_MERGE_APPLY;
  end

  for (genvar copy = 0; copy <= CLUSTER_GROUPS; copy++) begin : g_step
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_q[copy] <= '0;
      end else begin
        step_q[copy] <= step_next;
      end
    end
  end

  assign step = step_q[CLUSTER_GROUPS];
  assign op_step = step_q[CLUSTER_GROUPS-1:0];

  // Decode the table operation of this cycle from the registered step
  always_comb begin
    op = OP_NONE;
    if (step.start_load && load_strobe) begin
      op = OP_LOAD;
    end
    if (step.flush_close || step.end_close) begin
      op = OP_CLOSE;
    end
    if ((step.trigger && (pick_q != '0)) || (step.evict_trigger && victim_owed_q)) begin
      op = OP_TRIGGERED;
    end
    if ((step.release_closed && pick_closed_q) || step.evict_leave) begin
      op = OP_FREE;
    end
    if (step.merge_apply) begin
      op = OP_FOLD;
    end
    if (ctrl_all_clear) begin
      op = OP_CLEAR;
    end
  end

  assign op_target = ({CLUSTER_ENTRIES{step.start_load && load_strobe}} & load_target) |
      ({CLUSTER_ENTRIES{step.trigger}} & pick_q) |
      ({CLUSTER_ENTRIES{(step.evict_trigger && victim_owed_q) || step.merge_apply}} & target_q);
  assign op_source = ({CLUSTER_ENTRIES{step.release_closed && pick_closed_q}} & pick_q) |
      ({CLUSTER_ENTRIES{step.evict_leave}} & target_q) |
      ({CLUSTER_ENTRIES{step.merge_apply}} & source_q);
  assign op_close = table_valid & (({CLUSTER_ENTRIES{step.flush_close}}) |
      ({CLUSTER_ENTRIES{step.end_close}} & ~closed_bits(table_entry) &
       (close_link_q | close_window_q)));
  assign op_window = {CLUSTER_ENTRIES{step.end_close}} & table_valid &
      ~closed_bits(table_entry) & ~close_link_q & close_window_q;

  // Place from registers only. A clear comes only when the unit is idle,
  // so it never meets a placement.
  always_comb begin
    op_place = '0;
    if (place_go_q && !s3_late) begin
      op_place = s3_place;
    end else if (start_go_q) begin
      op_place = start_place_q;
    end
  end

  // Collect single fields of every entry
  function automatic logic [CLUSTER_ENTRIES-1:0] closed_bits(
      clu_entry_t [CLUSTER_ENTRIES-1:0] entries);
    logic [CLUSTER_ENTRIES-1:0] bits;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      bits[index] = entries[index].closed;
    end
    return bits;
  endfunction

  function automatic logic [CLUSTER_ENTRIES-1:0] owed_bits(
      clu_entry_t [CLUSTER_ENTRIES-1:0] entries);
    logic [CLUSTER_ENTRIES-1:0] bits;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      bits[index] = entries[index].peak_trig && !entries[index].triggered;
    end
    return bits;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // Flag the idle state in a flop of its own for the unit's idle output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= state_next == S_IDLE;
    end
  end

  // Flag a cycle that places a detection one cycle ahead, so that the
  // placement depends on no state decode. Each flag also depends on the
  // detection, which keeps synthesis from folding it into the state register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_go_q <= 1'b0;
    end else begin
      place_go_q <= !ctrl_all_clear && (state_next == S_IDLE) &&
          (s2_move ? s2_is_det : (is_det && !s3_done));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_go_q <= 1'b0;
    end else begin
      start_go_q <= !ctrl_all_clear && (state_q == S_EVICT_FLOOR) &&
          !(floor_valid && seq_before(s3_item.det.time_seq, floor_seq));
    end
  end

  // Remember where a release run returns to
  always_ff @(posedge clk) begin
    if (state_q == S_FLUSH_CLOSE) begin
      after_q <= AFTER_FLUSH;
    end else if (state_q == S_END_CLOSE) begin
      after_q <= AFTER_END;
    end else if (state_q == S_EVICT_LEAVE) begin
      after_q <= AFTER_EVICT;
    end
  end

  // Track the owed triggers and the entries still to fold
  always_ff @(posedge clk) begin
    case (state_q)
      S_FLUSH_CLOSE: mask_q <= table_valid & owed_bits(table_entry);
      S_END_CLOSE: begin
        mask_q <= table_valid & owed_bits(table_entry) &
            (past_peak_q | closed_bits(table_entry) | close_link_q | close_window_q);
      end
      S_TRIGGER: mask_q <= mask_q & ~pick_q;
      S_IDLE: begin
        if (is_det) begin
          mask_q <= friend_rest;
        end
      end
      S_MERGE_APPLY: mask_q <= mask_q & ~source_q;
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == S_IDLE && is_det) begin
      target_q <= s3_place;
    end else if (state_q == S_EVICT_PICK) begin
      target_q <= release_pick;
    end
  end  // Pick the next trigger or release one cycle ahead, with its closed bit,
  // so that no table operation waits for a pick
  always_ff @(posedge clk) begin
    if (state_q == S_TRIGGER_PICK) begin
      pick_q <= earliest(mask_q, table_earlier);
    end else if (state_q == S_RELEASE_PICK) begin
      pick_q <= release_pick;
      pick_closed_q <= (release_pick & closed_bits(table_entry)) != '0;
    end else if ((state_q == S_TRIGGER && emit_trigger) ||
                 (state_q == S_RELEASE && emit_candidate)) begin
      pick_q <= pick_next;
      pick_closed_q <= (pick_next & closed_bits(table_entry)) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_EVICT_PICK) begin
      victim_owed_q <= (release_pick & owed_bits(table_entry)) != '0;
    end
  end

  // Take the lowest free entry for a detection after an eviction
  always_ff @(posedge clk) begin
    if (state_q == S_EVICT_FLOOR) begin
      start_place_q <= free_low;
    end
  end

  // Fold one friend: pick, read, compare, apply
  always_ff @(posedge clk) begin
    if (state_q == S_MERGE_PICK) begin
      source_q <= lowest(mask_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_MERGE_READ) begin
      fold_entry_q <= pick_entry(table_entry, source_q);
      fold_into_q <= pick_entry(table_entry, target_q);
      fold_source_earlier_q <= (earlier_row(table_earlier, source_q) & target_q) != '0;
      fold_target_earlier_q <= (earlier_row(table_earlier, target_q) & source_q) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_MERGE_COMPARE) begin
      fold_first_q <= seq_before(fold_entry_q.first, fold_into_q.first);
      fold_last_q <= seq_before(fold_into_q.last, fold_entry_q.last);
      fold_peak_q <= (fold_entry_q.peak_snr > fold_into_q.peak_snr) ||
          ((fold_entry_q.peak_snr == fold_into_q.peak_snr) &&
           (fold_source_earlier_q ||
            (!fold_target_earlier_q && (fold_entry_q.peak_dm < fold_into_q.peak_dm))));
    end
  end

  function automatic logic [CLUSTER_ENTRIES-1:0] earlier_row(
      logic [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] earlier, logic [CLUSTER_ENTRIES-1:0] onehot);
    logic [CLUSTER_ENTRIES-1:0] row;
    row = '0;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (onehot[index]) begin
        row = row | earlier[index];
      end
    end
    return row;
  endfunction

  assign op_fold_entry = fold_entry_q;
  assign op_fold_first = fold_first_q;
  assign op_fold_last  = fold_last_q;
  assign op_fold_peak  = fold_peak_q;

  // Compare the entries with the block's watermark
  always_ff @(posedge clk) begin
    if (state_q == S_END_MARK) begin
      mark_q <= block_end_q + SEQ_W'(s3_item.wm_off);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_END_LIMIT) begin
      mark_link_q   <= mark_q - SEQ_W'(cfg_q.clus_time_link);
      mark_window_q <= mark_q - SEQ_W'(cfg_q.clus_max_window);
    end
  end

  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_close
    always_ff @(posedge clk) begin
      if (state_q == S_END_COMPARE) begin
        close_link_q[index] <= seq_before(table_entry[index].last, mark_link_q);
        close_window_q[index] <= seq_before(table_entry[index].first, mark_window_q);
        past_peak_q[index] <= seq_before(table_entry[index].peak_time, mark_link_q);
      end
    end
  end

  // Check the detection against a floor raised by eviction
  always_ff @(posedge clk) begin
    if (state_q == S_EVICT_FLOOR) begin
      late_q <= floor_valid && seq_before(s3_item.det.time_seq, floor_seq);
    end
  end

  // Take the block's key and settings at its start
  always_ff @(posedge clk) begin
    if (start_latch) begin
      beam_q <= s1_item.det.beam;
      block_end_q <= s1_item.det.block_end_seq;
      pass_q <= s1_item.det.pass;
      first_q <= s1_item.det.first;
      cfg_q <= s1_item.det.cfg;
    end
  end

  // Per-beam valid bits, floors and last keys
  mfrb_cluster_beam u_beam (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (ctrl_all_clear),
    .beam               (beam_q),
    .block_end          (block_end_q),
    .block_pass         (pass_q),
    .block_first        (first_q),
    .rw_clu_generation  (rw_clu_generation),
    .fdmt_clu_issue     (fdmt_clu_issue),
    .fdmt_clu_issue_beam(fdmt_clu_issue_beam),
    .start_swap         (state_q == S_START_SWAP),
    .start_key          (state_q == S_START_KEY),
    .start_done         (state_q == S_START_DONE),
    .ram_we             (ram_we),
    .table_valid        (table_valid),
    .floor_write        (floor_write),
    .floor_clear        (floor_clear),
    .floor_next         (floor_next),
    .resident_hit       (resident_hit),
    .resident_valid     (resident_valid),
    .ram_raddr          (ram_raddr),
    .ram_waddr          (ram_waddr),
    .load_valid         (load_valid),
    .time_back          (time_back),
    .epoch_count        (epoch_count),
    .old_epoch          (old_epoch),
    .floor_valid        (floor_valid),
    .floor_seq          (floor_seq)
  );

  // Register one record a cycle for the queue side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      trig_valid_q <= 1'b0;
      restart_q <= 1'b0;
      evict_q <= 1'b0;
      late_drop_q <= 1'b0;
    end else if (cand_valid_q || trig_valid_q || restart_q || evict_q || late_drop_q ||
                 emit_candidate || emit_trigger || emit_restart || evict || late_drop) begin
      cand_valid_q <= emit_candidate && !ctrl_all_clear;
      trig_valid_q <= emit_trigger && !ctrl_all_clear;
      restart_q <= emit_restart && !ctrl_all_clear;
      evict_q <= evict && !ctrl_all_clear;
      late_drop_q <= late_drop && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_candidate) begin
      cand_q <= '0;
      cand_q.head.kind <= REC_CANDIDATE;
      cand_q.head.beam <= 8'(beam_q);
      cand_q.head.seq <= emit_entry.peak_time;
      cand_q.dm <= emit_entry.peak_dm;
      cand_q.width <= emit_entry.peak_width;
      cand_q.snr <= emit_entry.peak_snr;
      cand_q.members <= emit_entry.members;
      cand_q.flags <= (emit_evicted ? FLAG_EVICTED : 8'h00) |
          (emit_entry.triggered ? FLAG_TRIGGERED : 8'h00) |
          (emit_entry.window ? FLAG_WINDOW : 8'h00);
      cand_q.passes <= 8'(emit_entry.passes);
      cand_q.dm_min <= emit_entry.dm_min;
      cand_q.dm_max <= emit_entry.dm_max;
      cand_q.first_seq <= emit_entry.first;
      cand_q.last_seq <= emit_entry.last;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_trigger) begin
      trig_q.beam <= beam_q;
      trig_q.peak_seq <= emit_entry.peak_time;
      trig_q.dm <= emit_entry.peak_dm;
      trig_q.width <= emit_entry.peak_width;
      trig_q.snr <= emit_entry.peak_snr;
      trig_q.epoch_count <= epoch_count;
      trig_q.old_epoch <= old_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_candidate || emit_trigger) begin
      blk_q.cand_rate   <= cfg_q.cand_rate;
      blk_q.trig_rate   <= cfg_q.trig_rate;
      blk_q.rate_window <= cfg_q.rate_window;
      blk_q.block_end   <= block_end_q;
    end
  end

  assign seq_idle = idle_q;
  assign clu_cq_cand_valid = cand_valid_q;
  assign clu_cq_cand = cand_q;
  assign clu_cq_trig_valid = trig_valid_q;
  assign clu_cq_trig = trig_q;
  assign clu_cq_cand_blk = blk_q;
  assign clu_cq_trig_blk = blk_q;
  assign clu_cq_beam_clear = restart_q;
  assign clu_cq_clear_beam = beam_q;
  assign clu_ctrl_evict = evict_q;
  assign clu_ctrl_late_drop = late_drop_q;

endmodule
