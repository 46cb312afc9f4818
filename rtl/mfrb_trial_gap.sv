// Trial gap tracking

module mfrb_trial_gap
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  ctrl_all_clear,
  input  logic                  rw_trl_gap_valid,
  input  logic [    BEAM_W-1:0] rw_trl_gap_beam,
  input  logic [     SEQ_W-1:0] rw_trl_gap_seq,
  input  logic [     SEQ_W-1:0] rw_trl_gap_next,
  input  logic                  ctx_gap_valid,
  input  logic [    BEAM_W-1:0] ctx_gap_beam,
  input  logic [    PASS_W-1:0] ctx_gap_pass,
  input  logic                  ctx_gap_first,
  input  logic [     SEQ_W-1:0] ctx_gap_end,
  output logic                  gap_ctx_busy,
  output logic                  gap_ctx_done,
  output logic [GAP_DIST_W-1:0] gap_ctx_dist,
  output logic                  gap_chk_drop,
  output logic                  gap_chk_restart
);

  localparam int unsigned COUNT_W = GAP_PTR_W + 1;
  localparam int unsigned LENGTH_W = 16;
  localparam logic [SEQ_W-1:0] DIST_MAX = SEQ_W'((1 << GAP_DIST_W) - 1);
  localparam int unsigned RAM_DEPTH = NUM_BEAMS * GAP_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned READ_LATENCY = 4;

  // One pipelined wrapper takes at most eight groups of eight 128-word
  // macros, so the full configuration splits the RAM into two parts
  localparam int unsigned PART_DEPTH_MAX = 8192;
  localparam int unsigned PARTS = (RAM_DEPTH > PART_DEPTH_MAX) ? RAM_DEPTH / PART_DEPTH_MAX : 1;
  localparam int unsigned PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int unsigned PART_DEPTH = RAM_DEPTH / PARTS;
  localparam int unsigned PART_ADDR_W = $clog2(PART_DEPTH);

  // Copies of the looked-up beam, one-hot, each for one group of per-beam
  // selects
  localparam int unsigned SEL_PREV = 0;
  localparam int unsigned SEL_NEWEST = 1;
  localparam int unsigned SEL_LAST = 2;
  localparam int unsigned SEL_HEAD = 3;
  localparam int unsigned SEL_CONTROL = 4;
  localparam int unsigned SEL_COPIES = 5;

  // Copies of the registered report's beam, one-hot and zero without a
  // report, each for one group of per-beam selects
  localparam int unsigned REPORT_KNOWN = 0;
  localparam int unsigned REPORT_QUEUE = 1;
  localparam int unsigned REPORT_PUSH = 2;
  localparam int unsigned REPORT_COPIES = 3;

  // Low bits of the distance that a gap must keep from the newest gap
  localparam int unsigned NEAR_W = $clog2(GAP_SPAN_MIN + 1);

  // Pending gap, its first missing sample and its length
  typedef struct packed {
    logic [SEQ_W-1:0]    first;
    logic [LENGTH_W-1:0] length;
  } pending_t;

  typedef enum logic [2:0] {
    LOOK_IDLE,
    LOOK_SELECT,
    LOOK_DECIDE,
    LOOK_WALK,
    LOOK_FINISH,
    LOOK_DONE
  } look_e;

  // Lookup request and gap report, registered
  logic                                        request_valid_q;
  logic     [       BEAM_W-1:0]                request_beam_q;
  logic     [       PASS_W-1:0]                request_pass_q;
  logic                                        request_first_q;
  logic     [        SEQ_W-1:0]                request_end_q;
  logic                                        report_valid_q;
  logic     [       BEAM_W-1:0]                report_beam_q;
  logic     [        SEQ_W-1:0]                report_seq_q;
  logic     [        SEQ_W-1:0]                report_next_q;
  logic     [REPORT_COPIES-1:0][NUM_BEAMS-1:0] report_onehot_q;
  logic     [    NUM_BEAMS-1:0]                report_onehot;
  logic     [      COUNT_W-1:0]                report_count;
  logic     [    GAP_PTR_W-1:0]                report_head;
  logic                                        report_known;

  // Queue of each beam
  logic     [    NUM_BEAMS-1:0][  COUNT_W-1:0] count_q;
  logic     [    NUM_BEAMS-1:0][GAP_PTR_W-1:0] head_q;
  logic     [    NUM_BEAMS-1:0]                newest_known_q;
  logic     [    NUM_BEAMS-1:0][    SEQ_W-1:0] newest_first_q;
  logic     [    NUM_BEAMS-1:0][    SEQ_W-1:0] newest_next_q;
  logic     [    NUM_BEAMS-1:0]                known_q;
  logic     [    NUM_BEAMS-1:0][    SEQ_W-1:0] last_q;
  logic     [    NUM_BEAMS-1:0]                prev_known_q;
  logic     [    NUM_BEAMS-1:0][    SEQ_W-1:0] prev_end_q;
  logic     [    NUM_BEAMS-1:0][   PASS_W-1:0] prev_pass_q;
  logic     [    NUM_BEAMS-1:0]                restarted_q;
  logic     [    NUM_BEAMS-1:0]                first_seen_q;
  logic     [      COUNT_W-1:0]                push_lookup_pop;
  logic                                        report_same;
  logic     [        SEQ_W-1:0]                entry_next_q;
  logic     [        SEQ_W-1:0]                entry_first_q;
  logic     [        SEQ_W-1:0]                previous_seq_q;
  logic                                        previous_added_q;
  logic     [        SEQ_W-1:0]                newest_first;
  logic     [      COUNT_W-1:0]                push_left;
  logic                                        push_looked;
  logic     [        SEQ_W-1:0]                push_apart;
  logic     [        SEQ_W-1:0]                push_span;
  logic                                        push_restart;
  logic                                        push_extend;
  logic                                        push_drop;
  logic     [    NUM_BEAMS-1:0]                restart;
  logic     [    NUM_BEAMS-1:0]                drop;
  logic     [    NUM_BEAMS-1:0]                added;

  // Lookup
  look_e                                       state_q;
  logic     [       BEAM_W-1:0]                beam_q;
  logic     [   SEL_COPIES-1:0][NUM_BEAMS-1:0] beam_onehot_q;
  logic     [    NUM_BEAMS-1:0]                beam_onehot;
  logic     [        SEQ_W-1:0]                look_prev_end;
  logic     [       PASS_W-1:0]                look_prev_pass;
  logic                                        look_prev_known;
  logic     [      COUNT_W-1:0]                look_count;
  logic     [        SEQ_W-1:0]                look_newest_next;
  logic                                        look_known;
  logic     [        SEQ_W-1:0]                look_last;
  logic                                        look_restarted;
  logic     [    GAP_PTR_W-1:0]                look_head;
  logic                                        look_restart;
  logic                                        look_drop;
  logic     [        SEQ_W-1:0]                end_q;
  logic     [       PASS_W-1:0]                pass_q;
  logic                                        first_q;
  logic     [      COUNT_W-1:0]                count_snap_q;
  logic     [        SEQ_W-1:0]                newest_last_q;
  logic                                        newest_inside_q;
  logic                                        discard_q;
  logic                                        hold_q;
  logic                                        cancel_q;
  logic                                        taken_q;
  logic                                        flush_q;
  logic     [        SEQ_W-1:0]                taken_last_q;
  logic                                        known_sel_q;
  logic     [        SEQ_W-1:0]                last_sel_q;

  logic     [        SEQ_W-1:0]                key_step;
  logic                                        backward;
  logic                                        cancel;
  logic                                        quiet;
  logic     [        SEQ_W-1:0]                newest_reach;
  logic     [        SEQ_W-1:0]                dist_full;
  logic     [        SEQ_W-1:0]                last_new;
  logic                                        flush;
  logic                                        take;
  logic                                        take_pop;
  logic     [      COUNT_W-1:0]                pop_count;

  // Pending-gap RAM
  logic                                        ram_read;
  logic     [    GAP_PTR_W-1:0]                read_ptr;
  logic     [   RAM_ADDR_W-1:0]                read_addr;
  logic     [       PART_W-1:0]                read_part;
  pending_t [        PARTS-1:0]                part_rdata;
  pending_t                                    read_entry;
  logic                                        ram_write;
  logic     [    GAP_PTR_W-1:0]                write_ptr;
  pending_t                                    write_entry;
  logic                                        write_valid_q;
  logic     [   RAM_ADDR_W-1:0]                write_addr_q;
  pending_t                                    write_entry_q;
  logic     [       PART_W-1:0]                write_part;

  // Walk of the queue
  logic     [    GAP_PTR_W-1:0]                walk_ptr_q;
  logic     [      COUNT_W-1:0]                walk_left_q;
  logic     [ READ_LATENCY-1:0]                read_valid_q;
  logic     [ READ_LATENCY-1:0][GAP_PTR_W-1:0] read_slot_q;
  logic     [ READ_LATENCY-1:0][   PART_W-1:0] read_part_q;
  logic                                        look_valid_q;
  logic                                        look_inside_q;
  logic     [    GAP_PTR_W-1:0]                look_slot_q;
  pending_t                                    look_entry_q;
  logic                                        walk_stop;
  logic                                        walk_end;
  logic                                        walk_issue;

  // Register the lookup request and each gap report, so that both reach the
  // lookup and the queues one cycle after the ports and keep their order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      report_valid_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      request_valid_q <= 1'b0;
      report_valid_q  <= 1'b0;
    end else begin
      request_valid_q <= ctx_gap_valid;
      report_valid_q  <= rw_trl_gap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_gap_valid) begin
      request_beam_q  <= ctx_gap_beam;
      request_pass_q  <= ctx_gap_pass;
      request_first_q <= ctx_gap_first;
      request_end_q   <= ctx_gap_end;
    end
  end

  always_comb begin
    report_onehot = '0;
    report_onehot[rw_trl_gap_beam] = rw_trl_gap_valid;
  end

  for (genvar copy = 0; copy < REPORT_COPIES; copy++) begin : g_report_copy
    // Keep every copy, as for the lookup's beam
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_onehot_q[copy] <= '0;
      end else if (ctrl_all_clear) begin
        report_onehot_q[copy] <= '0;
      end else begin
        report_onehot_q[copy] <= report_onehot;
      end
    end
  end

  // Copy the reported beam's newest gap as the report is registered. The
  // report decided in the same cycle may change that gap, so its end is taken
  // from that report when the beams match, and its first sample is chosen in
  // the next cycle, once it is known whether that report took a new entry.
  assign report_same = report_valid_q && (report_beam_q == rw_trl_gap_beam);

  always_ff @(posedge clk) begin
    if (rw_trl_gap_valid) begin
      report_beam_q    <= rw_trl_gap_beam;
      report_seq_q     <= rw_trl_gap_seq;
      report_next_q    <= rw_trl_gap_next;
      entry_next_q     <= report_same ? report_next_q : newest_next_q[rw_trl_gap_beam];
      entry_first_q    <= newest_first_q[rw_trl_gap_beam];
      previous_seq_q   <= report_seq_q;
      previous_added_q <= report_same && !push_extend;
    end
  end

  assign newest_first = previous_added_q ? previous_seq_q : entry_first_q;

  // Select the reported beam's state
  always_comb begin
    report_count = '0;
    report_head  = '0;
    report_known = 1'b0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (report_onehot_q[REPORT_KNOWN][beam]) begin
        report_known |= newest_known_q[beam];
      end
      if (report_onehot_q[REPORT_QUEUE][beam]) begin
        report_count |= count_q[beam];
        report_head |= head_q[beam];
      end
    end
  end

  // Select the looked-up beam's state. Each group of arrays takes its own
  // one-hot copy of the beam, because one binary select register would fan
  // out to every bit of every array.
  always_comb begin
    look_prev_end    = '0;
    look_prev_pass   = '0;
    look_prev_known  = 1'b0;
    look_count       = '0;
    look_newest_next = '0;
    look_known       = 1'b0;
    look_last        = '0;
    look_restarted   = 1'b0;
    look_head        = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (beam_onehot_q[SEL_PREV][beam]) begin
        look_prev_end |= prev_end_q[beam];
        look_prev_pass |= prev_pass_q[beam];
        look_prev_known |= prev_known_q[beam];
      end
      if (beam_onehot_q[SEL_NEWEST][beam]) begin
        look_count |= count_q[beam];
        look_newest_next |= newest_next_q[beam];
      end
      if (beam_onehot_q[SEL_LAST][beam]) begin
        look_known |= known_q[beam];
        look_last |= last_q[beam];
        look_restarted |= restarted_q[beam];
      end
      if (beam_onehot_q[SEL_HEAD][beam]) begin
        look_head |= head_q[beam];
      end
    end
  end

  // Match a gap report with the looked-up beam by its beam number
  assign look_restart = report_valid_q && push_restart && (report_beam_q == beam_q);
  assign look_drop = report_valid_q && push_drop && (report_beam_q == beam_q);

  // Find a restart behind the previous lookup of the beam. Its first block
  // has a key that is not above the key of that lookup.
  assign key_step = end_q - look_prev_end;
  assign backward = first_q && look_prev_known &&
                    (key_step[SEQ_W-1] || ((key_step == '0) && (pass_q <= look_prev_pass)));

  // A gap report that restarts the looked-up beam cancels the rest of the
  // lookup, because its copy of the beam's state is gone
  assign cancel = cancel_q || ((state_q != LOOK_IDLE) && look_restart);
  assign quiet = cancel || hold_q;

  // Step through a lookup. The beam's state is copied first, then the queue
  // is flushed when every pending gap starts at or before the block end, or
  // else walked from its oldest entry while the entries start at or before
  // the block end. Gaps pushed during a lookup lie after the block end,
  // because the block is durable.
  assign flush = (count_snap_q != '0) && newest_inside_q;

  // Read the walk's entries back to back, at most the count copied in the
  // select step. A drop pops one entry a cycle at most, so the head never
  // passes the next entry to read while the reads go on.
  assign walk_stop = look_valid_q && !look_inside_q;
  assign walk_end = (state_q == LOOK_WALK) &&
                    (quiet || walk_stop || ((walk_left_q == '0) && (read_valid_q == '0)));
  assign walk_issue = (state_q == LOOK_WALK) && (walk_left_q != '0) && !cancel_q && !walk_stop;

  // Reads leave out a restart in the same cycle, which comes late from the
  // gap report. Such a read is dropped when the walk ends, in the same cycle
  // or, after the decide step, one cycle later.
  assign ram_read = ((state_q == LOOK_DECIDE) && !cancel_q && !hold_q && !discard_q && (count_snap_q != '0) &&
                     !flush) || walk_issue;
  assign read_ptr = (state_q == LOOK_DECIDE) ? look_head : walk_ptr_q;

  // Take an entry that starts at or before the block end. It is popped only
  // while it is still at the head, because a drop from a full queue may
  // already have removed it.
  assign take = look_valid_q && look_inside_q && !quiet;
  assign take_pop = look_valid_q && look_inside_q && !cancel_q && !hold_q && (look_head == look_slot_q);

  // Pops leave out a restart of the looked-up beam in the same cycle. That
  // restart empties the queue and keeps the new gap from being joined or
  // dropping an entry, so the pop makes no difference, and the restart check
  // stays off the path into the write register.
  always_comb begin
    pop_count = '0;
    if ((state_q == LOOK_DECIDE) && !cancel_q && !hold_q && (discard_q || flush)) begin
      pop_count = count_snap_q;
    end else if (take_pop) begin
      pop_count = COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOOK_IDLE;
    end else if (ctrl_all_clear) begin
      state_q <= LOOK_IDLE;
    end else begin
      case (state_q)
        LOOK_IDLE: begin
          if (request_valid_q) begin
            state_q <= LOOK_SELECT;
          end
        end
        LOOK_SELECT: state_q <= LOOK_DECIDE;
        LOOK_DECIDE: state_q <= ram_read ? LOOK_WALK : LOOK_FINISH;
        LOOK_WALK: begin
          if (walk_end) begin
            state_q <= LOOK_FINISH;
          end
        end
        LOOK_FINISH: state_q <= LOOK_DONE;
        default: state_q <= LOOK_IDLE;
      endcase
    end
  end

  always_comb begin
    beam_onehot = '0;
    beam_onehot[request_beam_q] = 1'b1;
  end

  for (genvar copy = 0; copy < SEL_COPIES; copy++) begin : g_select_copy
    // Keep every copy. Synthesis would merge the equal registers back into
    // one select of the whole state.
    (* keep *)
    always_ff @(posedge clk) begin
      if (request_valid_q && (state_q == LOOK_IDLE)) begin
        beam_onehot_q[copy] <= beam_onehot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid_q && (state_q == LOOK_IDLE)) begin
      beam_q   <= request_beam_q;
      end_q    <= request_end_q;
      pass_q   <= request_pass_q;
      first_q  <= request_first_q;
      cancel_q <= 1'b0;
    end else if (cancel) begin
      cancel_q <= 1'b1;
    end
    if (state_q == LOOK_SELECT) begin
      count_snap_q    <= look_count - COUNT_W'(look_drop);
      newest_last_q   <= look_newest_next - 1'b1;
      newest_inside_q <= !newest_reach[SEQ_W-1];
      known_sel_q     <= look_known;
      last_sel_q      <= look_last;
      discard_q       <= backward && !look_restarted;
      hold_q          <= look_restarted && !first_q;
    end
    if (state_q == LOOK_DECIDE) begin
      taken_q <= 1'b0;
      flush_q <= flush && !discard_q;
      if (discard_q) begin
        known_sel_q <= 1'b0;
      end
    end
    if (take) begin
      taken_q      <= 1'b1;
      taken_last_q <= look_entry_q.first + SEQ_W'(look_entry_q.length) - 1'b1;
    end
    if ((state_q == LOOK_FINISH) && !quiet && (flush_q || taken_q)) begin
      known_sel_q <= 1'b1;
      last_sel_q  <= last_new;
    end
  end

  // Advance the walk
  always_ff @(posedge clk) begin
    if (ram_read) begin
      walk_ptr_q  <= read_ptr + 1'b1;
      walk_left_q <= ((state_q == LOOK_DECIDE) ? count_snap_q : walk_left_q) - 1'b1;
    end
  end

  // Follow each read to its data, and drop the reads still in flight when
  // the walk ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      look_valid_q <= 1'b0;
    end else if (ctrl_all_clear || walk_end) begin
      read_valid_q <= '0;
      look_valid_q <= 1'b0;
    end else begin
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], ram_read};
      look_valid_q <= read_valid_q[READ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_slot_q[0] <= read_ptr;
      read_part_q[0] <= read_part;
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      if (read_valid_q[stage-1]) begin
        read_slot_q[stage] <= read_slot_q[stage-1];
        read_part_q[stage] <= read_part_q[stage-1];
      end
    end
  end

  // Compare the entry read with the block end in a register of its own, so
  // that the 48-bit compare does not share a cycle with the pop and the push
  // logic behind it
  always_ff @(posedge clk) begin
    if (read_valid_q[READ_LATENCY-1]) begin
      look_entry_q  <= read_entry;
      look_slot_q   <= read_slot_q[READ_LATENCY-1];
      look_inside_q <= !seq_before(end_q, read_entry.first);
    end
  end

  // Tell in the select step whether the newest gap ends at or before the
  // block end. The decide step then starts its pops from a flop instead of
  // a 48-bit subtract.
  assign newest_reach = end_q - look_newest_next + 1'b1;

  // Form the last missing sample of the newest gap taken. Both candidates
  // are registered when they are found, so the finish step only selects.
  assign last_new = flush_q ? newest_last_q : taken_last_q;

  // Measure the distance from the block end back to the last missing sample.
  // A gap that reaches past the block end counts as distance 0.
  assign dist_full = end_q - last_sel_q;

  always_comb begin
    if (!known_sel_q) begin
      gap_ctx_dist = GAP_DIST_W'(DIST_MAX);
    end else if (dist_full[SEQ_W-1]) begin
      gap_ctx_dist = '0;
    end else if (dist_full > DIST_MAX) begin
      gap_ctx_dist = GAP_DIST_W'(DIST_MAX);
    end else begin
      gap_ctx_dist = GAP_DIST_W'(dist_full);
    end
  end

  assign gap_ctx_busy = request_valid_q || (state_q != LOOK_IDLE);
  assign gap_ctx_done = state_q == LOOK_DONE;

  // Decide on a gap report from its beam's state. A gap that starts before
  // the end of the newest gap of its beam shows that the beam has restarted
  // at an earlier sample since that gap.
  assign push_lookup_pop = (beam_q == report_beam_q) ? pop_count : '0;
  assign push_left = report_count - push_lookup_pop;
  assign push_looked = (request_valid_q && (state_q == LOOK_IDLE) && (request_beam_q == report_beam_q)) ||
                       ((state_q != LOOK_IDLE) && (beam_q == report_beam_q));
  assign push_apart = report_seq_q - entry_next_q;
  assign push_span = report_next_q - newest_first;
  assign push_restart = report_known && push_apart[SEQ_W-1];

  // A gap that starts less than the shortest span after the newest entry ends
  // extends that entry, because every block end in between is gapped in every
  // group either way. A lag fill of one sample a period thus takes one entry.
  // The newest entry is not extended during a lookup of its beam, because the
  // lookup may have read it already, nor past the length field.
  assign push_extend = !push_restart && (push_left != '0) && !push_looked &&
                       (push_apart[SEQ_W-1:NEAR_W] == '0) && (push_apart[NEAR_W-1:0] < NEAR_W'(GAP_SPAN_MIN)) &&
                       (push_span[SEQ_W-1:LENGTH_W] == '0);

  // Drop the oldest entry of a full queue. Entries kept apart start at least
  // GAP_SPAN_MIN + 1 samples apart, so the next entry lies more than the back
  // end's lag behind the new gap and every later block of the beam takes it.
  assign push_drop = !push_restart && !push_extend && (push_left == COUNT_W'(GAP_DEPTH));

  // Queue the gaps of each beam
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic push;
    logic looked;
    logic selected;
    logic [COUNT_W-1:0] lookup_pop;
    logic [COUNT_W-1:0] pop;

    assign push = report_onehot_q[REPORT_PUSH][beam];
    assign looked = beam_onehot_q[SEL_CONTROL][beam];
    assign selected = (state_q == LOOK_SELECT) && looked;
    assign lookup_pop = looked ? pop_count : '0;
    assign restart[beam] = push && push_restart;
    assign drop[beam] = push && push_drop;
    assign added[beam] = push && !push_extend;

    // A restart takes every entry off the queue and the new gap goes behind them
    always_comb begin
      if (restart[beam]) begin
        pop = count_q[beam];
      end else if (drop[beam] && (lookup_pop == '0)) begin
        pop = COUNT_W'(1);
      end else begin
        pop = lookup_pop;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[beam] <= '0;
        head_q[beam]  <= '0;
      end else if (ctrl_all_clear) begin
        count_q[beam] <= '0;
        head_q[beam]  <= '0;
      end else begin
        if (push || (pop != '0)) begin
          count_q[beam] <= count_q[beam] - pop + COUNT_W'(added[beam]);
        end
        if (pop != '0) begin
          head_q[beam] <= head_q[beam] + GAP_PTR_W'(pop);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        newest_next_q[beam] <= report_next_q;
        if (added[beam]) begin
          newest_first_q[beam] <= report_seq_q;
        end
      end
    end

    // Track the newest end, and forget it when a restart found at a lookup
    // empties the queue, so that the next gap of the new run is not taken
    // for another restart
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        newest_known_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        newest_known_q[beam] <= 1'b0;
      end else if (push) begin
        newest_known_q[beam] <= 1'b1;
      end else if ((state_q == LOOK_DECIDE) && looked && discard_q && !quiet) begin
        newest_known_q[beam] <= 1'b0;
      end
    end

    // Record the last missing sample of the newest gap taken, and forget it
    // at a restart
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        known_q[beam] <= 1'b0;
      end else if (restart[beam]) begin
        known_q[beam] <= 1'b0;
      end else if ((state_q == LOOK_DECIDE) && looked && discard_q && !quiet) begin
        known_q[beam] <= 1'b0;
      end else if ((state_q == LOOK_FINISH) && looked && !quiet && (flush_q || taken_q)) begin
        known_q[beam] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if ((state_q == LOOK_FINISH) && looked && !quiet && (flush_q || taken_q)) begin
        last_q[beam] <= last_new;
      end
    end

    // Keep the key of the previous lookup, and whether a first block was
    // looked up since the newest gap. A restart found by a gap before the
    // first block of the new run leaves blocks of the old run in flight,
    // whose lookups must not take the new run's gaps.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_known_q[beam] <= 1'b0;
        restarted_q[beam]  <= 1'b0;
        first_seen_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        prev_known_q[beam] <= 1'b0;
        restarted_q[beam]  <= 1'b0;
        first_seen_q[beam] <= 1'b0;
      end else begin
        if (selected) begin
          prev_known_q[beam] <= 1'b1;
        end
        if (selected && first_q) begin
          restarted_q[beam] <= 1'b0;
        end else if (restart[beam] && !first_seen_q[beam]) begin
          restarted_q[beam] <= 1'b1;
        end
        if (selected && first_q) begin
          first_seen_q[beam] <= 1'b1;
        end else if (push) begin
          first_seen_q[beam] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (selected) begin
        prev_end_q[beam]  <= end_q;
        prev_pass_q[beam] <= pass_q;
      end
    end
  end

  // Write a new gap behind the newest entry, or rewrite the newest entry
  // when the gap extends it. New entries go to head plus count, which no
  // pop in the same cycle moves. A restart or a drop moves the head past
  // the slot, so the new gap becomes the oldest entry or replaces it.
  always_comb begin
    ram_write   = report_valid_q;
    write_ptr   = report_head + GAP_PTR_W'(report_count);
    write_entry = '{first: report_seq_q, length: LENGTH_W'(report_next_q - report_seq_q)};
    if (push_extend) begin
      write_ptr = write_ptr - 1'b1;
      write_entry.first = newest_first;
      write_entry.length = LENGTH_W'(push_span);
    end
  end

  // Register the write before it fans out to the parts. It lands one cycle
  // later than a read issued with it, which is safe because a walk reads only
  // entries pushed at least two cycles before, and a slot that a drop
  // overwrites has been read already.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      write_addr_q  <= RAM_ADDR_W'({report_beam_q, write_ptr});
      write_entry_q <= write_entry;
    end
  end

  // Split the RAM by its top address bits
  assign read_addr = RAM_ADDR_W'({beam_q, read_ptr});

  if (PARTS > 1) begin : g_parts
    assign read_part  = read_addr[RAM_ADDR_W-1-:PART_W];
    assign write_part = write_addr_q[RAM_ADDR_W-1-:PART_W];
    assign read_entry = part_rdata[read_part_q[READ_LATENCY-1]];
  end else begin : g_one_part
    logic [READ_LATENCY-1:0][PART_W-1:0] read_part_unused;

    assign read_part = '0;
    assign write_part = '0;
    assign read_entry = part_rdata[0];
    assign read_part_unused = read_part_q;
  end

  // Store every pending gap, a ring of GAP_DEPTH entries a beam
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic read_hit;
    logic write_hit;

    assign read_hit  = ram_read && (read_part == PART_W'(part));
    assign write_hit = write_valid_q && (write_part == PART_W'(part));

    mfrb_ram_1r1w #(
      .DEPTH           (PART_DEPTH),
      .WIDTH           ($bits(pending_t)),
      .PIPELINED       (1'b1),
      .EXPECTED_LATENCY(READ_LATENCY)
    ) u_pending_ram (
      .clk  (clk),
      .re   (read_hit),
      .raddr(PART_ADDR_W'(read_addr)),
      .rdata(part_rdata[part]),
      .we   (write_hit),
      .waddr(PART_ADDR_W'(write_addr_q)),
      .wdata(write_entry_q)
    );
  end

  // Flag a drop or a restart to the checker from flops, one cycle after the
  // report is decided, to keep the decision off the output path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_chk_drop    <= 1'b0;
      gap_chk_restart <= 1'b0;
    end else if (ctrl_all_clear) begin
      gap_chk_drop    <= 1'b0;
      gap_chk_restart <= 1'b0;
    end else begin
      gap_chk_drop    <= |drop;
      gap_chk_restart <= |restart;
    end
  end

endmodule
