// Cut-out copy engine

module mfrb_cutout_copy
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              ctrl_all_halt,
  input  logic                              ctrl_all_clear,
  input  logic        [         PAGE_W-1:0] ctrl_copy_hist_base,
  input  logic        [         PAGE_W-1:0] ctrl_copy_cutout_base,
  input  logic        [    SLOT_SIZE_W-1:0] ctrl_copy_slot_size,
  input  ring_state_t [      NUM_BEAMS-1:0] rw_copy_ring_state,
  input  logic                              adm_copy_push,
  input  logic                              queue_copy_valid,
  input  cut_entry_t                        queue_copy_entry,
  output logic                              copy_queue_ready,
  output logic                              copy_mm_rd_valid,
  output mm_rd_req_t                        copy_mm_rd_req,
  input  logic                              mm_copy_rd_ready,
  input  logic                              mm_copy_rd_valid,
  input  mm_rd_data_t                       mm_copy_rd_data,
  output logic                              copy_mm_wr_valid,
  output mm_wr_beat_t                       copy_mm_wr_beat,
  input  logic                              mm_copy_wr_ready,
  input  logic                              mm_copy_wr_done,
  output logic                              copy_out_valid,
  output rec_cutout_t                       copy_out_record,
  input  logic                              out_copy_ready,
  output logic                              copy_oldest_valid,
  output logic        [         BEAM_W-1:0] copy_oldest_beam,
  output logic        [          SEQ_W-1:0] copy_oldest_seq,
  output logic        [CUT_BUF_LEVEL_W-1:0] copy_buf_reserved,
  output logic                              copy_incomplete,
  output logic                              copy_idle
);

  localparam int unsigned SPEC_SHIFT = $clog2(SPEC_BEATS);
  localparam int unsigned BURST_BEATS = MEM_MAX_BURST;
  localparam int unsigned CHUNK_SAMPLES = (SPEC_BEATS >= BURST_BEATS) ? 1 : BURST_BEATS / SPEC_BEATS;
  localparam int unsigned CHUNK_SHIFT = $clog2(CHUNK_SAMPLES);
  localparam int unsigned CHUNK_W = CHUNK_SHIFT + 1;
  localparam int unsigned BUF_BEATS = CUT_BUF_BEATS;
  localparam int unsigned BEATS_W = CUT_LEN_W + SPEC_SHIFT + 1;
  localparam int unsigned HIST_W = $clog2(HIST_DEPTH);
  localparam int unsigned BEAM_RING_SHIFT = HIST_W + SPEC_SHIFT;
  localparam int unsigned PAGE_BEAT_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam int unsigned CAP_SHIFT = 12 - CHAN_W;
  localparam int unsigned CAP_W = SLOT_SIZE_W + CAP_SHIFT;
  localparam int unsigned PRODUCT_W = SLOT_W + SLOT_SIZE_W;
  localparam logic [BEATS_W-1:0] GROUP_BEATS = BEATS_W'(BURST_BEATS);
  localparam int unsigned WAIT_W = $clog2(CUT_WAIT_CYCLES + 1);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(CUT_WAIT_CYCLES);
  localparam int unsigned ORDER_W = $clog2(CUT_QUEUE_DEPTH) + 1;

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_SETUP,
    COPY_PLACE,
    COPY_RUN,
    COPY_WAIT_DONE,
    COPY_REPORT
  } copy_state_e;

  copy_state_e                                    state_q;
  copy_state_e                                    state_d;
  logic                                           start;
  logic                                           ring_started_q;
  logic        [          SEQ_W-1:0]              ring_durable_q;
  logic        [          SEQ_W-1:0]              ring_valid_from_q;
  logic        [      NUM_BEAMS-1:0]              generation_q;
  logic        [      NUM_BEAMS-1:0]              moved;
  logic        [        ORDER_W-1:0]              push_count;
  logic        [        ORDER_W-1:0]              start_count;
  logic        [        ORDER_W-1:0]              push_count_q;
  logic        [        ORDER_W-1:0]              start_count_q;
  logic        [      NUM_BEAMS-1:0]              restart_open_q;
  logic        [      NUM_BEAMS-1:0][ORDER_W-1:0] restart_end_q;
  logic                                           restarted_q;
  logic                                           epoch_moved;
  logic        [          SEQ_W-1:0]              epoch_gap;
  logic        [      CUT_LEN_W-1:0]              zero_samples;
  logic        [        CHUNK_W-1:0]              to_boundary;
  logic        [        CHUNK_W-1:0]              chunk;
  logic        [          SEQ_W-1:0]              chunk_end;
  logic                                           prepare;
  logic                                           durable_ok;
  logic                                           room_ok;
  logic                                           issue;
  logic                                           returned;
  logic                                           ret_last_beat;
  logic                                           ret_zero;
  logic                                           buf_push;
  logic        [     AXI_DATA_W-1:0]              buf_in;
  logic                                           buf_ready_unused;
  logic                                           buf_valid;
  logic        [     AXI_DATA_W-1:0]              buf_out;
  logic        [CUT_BUF_LEVEL_W-1:0]              buf_level_unused;
  logic                                           buf_pop;
  logic                                           group_start;
  logic                                           beat_zero;
  logic                                           beat_load;
  logic                                           beat_last;
  logic                                           mark_sent;
  logic                                           load_record;
  logic        [        BEATS_W-1:0]              avail;
  logic        [        BEATS_W-1:0]              group_next;
  logic                                           behind;
  logic                                           waiting;
  logic                                           durable_moved;
  logic                                           stopped;
  logic                                           err_unused;
  logic                                           last_unused;

  // Current cut-out
  cut_entry_t                                     cur_q;
  logic        [      PRODUCT_W-1:0]              slot_product_q;
  logic        [     MEM_ADDR_W-1:0]              slot_base_q;
  logic        [     MEM_ADDR_W-1:0]              ring_base_q;
  logic        [      CUT_LEN_W-1:0]              samples_q;
  logic        [          SEQ_W-1:0]              gap_q;
  logic        [          SEQ_W-1:0]              peak_q;
  logic        [        BEATS_W-1:0]              total_q;
  logic        [        BEATS_W-1:0]              prefix_q;
  logic                                           epoch_changed_q;
  logic                                           incomplete_q;
  logic        [          SEQ_W-1:0]              durable_seen_q;
  logic        [         WAIT_W-1:0]              wait_q;
  logic                                           timed_out_q;

  // Read side
  logic        [          SEQ_W-1:0]              rd_next_q;
  logic        [      CUT_LEN_W-1:0]              rd_left_q;
  logic                                           prep_valid_q;
  logic        [        CHUNK_W-1:0]              prep_chunk_q;
  logic        [          SEQ_W-1:0]              prep_end_q;
  logic        [     MEM_ADDR_W-1:0]              prep_addr_q;
  logic                                           req_valid_q;
  mm_rd_req_t                                     req_q;
  logic        [        BEATS_W-1:0]              issued_q;
  logic        [CUT_BUF_LEVEL_W-1:0]              reserved_q;
  logic        [        BEATS_W-1:0]              outstanding_q;

  // Return side
  logic        [          SEQ_W-1:0]              ret_sample_q;
  logic        [       SPEC_SHIFT:0]              ret_beat_q;
  logic        [      CUT_LEN_W-1:0]              ret_left_q;
  logic                                           ret_valid_q;
  logic        [     AXI_DATA_W-1:0]              ret_data_q;
  logic        [          SEQ_W-1:0]              ret_beat_sample_q;
  logic        [        BEATS_W-1:0]              pushed_q;

  // Write side
  logic        [        BEATS_W-1:0]              wr_next_q;
  logic        [        BEATS_W-1:0]              group_end_q;
  logic                                           group_active_q;
  logic                                           wr_valid_q;
  mm_wr_beat_t                                    wr_beat_q;
  logic                                           out_valid_q;
  rec_cutout_t                                    out_record_q;

  assign err_unused = mm_copy_rd_data.err;
  assign last_unused = mm_copy_rd_data.last;

  // Sequence the cut-out
  assign start = (state_q == COPY_IDLE) && queue_copy_valid && !ctrl_all_halt;
  assign mark_sent = wr_valid_q && mm_copy_wr_ready && wr_beat_q.mark;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      COPY_IDLE: begin
        if (start) begin
          state_d = COPY_SETUP;
        end
      end
      COPY_SETUP: state_d = COPY_PLACE;
      COPY_PLACE: state_d = COPY_RUN;
      COPY_RUN: begin
        if (total_q == '0) begin
          state_d = COPY_REPORT;
        end else if (mark_sent) begin
          state_d = COPY_WAIT_DONE;
        end
      end
      COPY_WAIT_DONE: begin
        if (mm_copy_wr_done) begin
          state_d = COPY_REPORT;
        end
      end
      COPY_REPORT: begin
        if (!out_valid_q) begin
          state_d = COPY_IDLE;
        end
      end
      default: state_d = COPY_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COPY_IDLE;
    end else if (ctrl_all_clear || (state_d != state_q)) begin
      state_q <= ctrl_all_clear ? COPY_IDLE : state_d;
    end
  end

  assign copy_queue_ready = start;

  // Follow the pass-0 ring of the beam being copied
  always_ff @(posedge clk) begin
    if (state_q != COPY_IDLE) begin
      ring_started_q    <= rw_copy_ring_state[cur_q.beam].started;
      ring_durable_q    <= rw_copy_ring_state[cur_q.beam].durable;
      ring_valid_from_q <= rw_copy_ring_state[cur_q.beam].valid_from;
    end
  end

  // Count the entries pushed and started, in admission order
  assign push_count  = push_count_q + ORDER_W'(adm_copy_push);
  assign start_count = start_count_q + ORDER_W'(start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q  <= '0;
      start_count_q <= '0;
    end else if (ctrl_all_clear || adm_copy_push || start) begin
      push_count_q  <= ctrl_all_clear ? '0 : push_count;
      start_count_q <= ctrl_all_clear ? '0 : start_count;
    end
  end

  // Mark the entries pushed before each beam's last restart. The generation
  // is watched rather than the epoch sample, because a restart can return to
  // the same sample.
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_restart
    assign moved[beam] = rw_copy_ring_state[beam].generation != generation_q[beam];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        generation_q[beam] <= 1'b0;
      end else if (ctrl_all_clear || moved[beam]) begin
        generation_q[beam] <= !ctrl_all_clear && rw_copy_ring_state[beam].generation;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_open_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        restart_open_q[beam] <= 1'b0;
      end else if (moved[beam]) begin
        restart_open_q[beam] <= push_count != start_count;
      end else if (restart_open_q[beam] && (start_count == restart_end_q[beam])) begin
        restart_open_q[beam] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (moved[beam]) begin
        restart_end_q[beam] <= push_count;
      end
    end
  end

  // Follow the restarts of the beam being copied from its start on
  always_ff @(posedge clk) begin
    if (start) begin
      restarted_q <= restart_open_q[queue_copy_entry.beam] || moved[queue_copy_entry.beam];
    end else if ((state_q != COPY_IDLE) && moved[cur_q.beam]) begin
      restarted_q <= 1'b1;
    end
  end

  // Take the entry and place the span
  always_ff @(posedge clk) begin
    if (start) begin
      cur_q <= queue_copy_entry;
    end
  end

  assign epoch_gap = cur_q.epoch - cur_q.first;

  always_ff @(posedge clk) begin
    if (state_q == COPY_SETUP) begin
      slot_product_q <= PRODUCT_W'(cur_q.slot) * PRODUCT_W'(ctrl_copy_slot_size);
      ring_base_q <= MEM_ADDR_W'({ctrl_copy_hist_base, PAGE_BEAT_SHIFT'(0)}) +
                     (MEM_ADDR_W'(cur_q.beam) << BEAM_RING_SHIFT);
      samples_q <= (CAP_W'(ctrl_copy_slot_size) << CAP_SHIFT) < CAP_W'(cur_q.len) ?
                   CUT_LEN_W'(CAP_W'(ctrl_copy_slot_size) << CAP_SHIFT) : cur_q.len;
      gap_q <= epoch_gap;
      peak_q <= cur_q.first + SEQ_W'(cur_q.len) - (SEQ_W'(1) << cur_q.pass) - SEQ_W'(CUT_MARGIN);
    end
  end

  // Samples before the epoch are written as zeros and not read. A cut-out of a
  // cluster from an earlier epoch reads nothing at all.
  always_comb begin
    if (cur_q.stale) begin
      zero_samples = samples_q;
    end else if ($signed(gap_q) <= 0) begin
      zero_samples = '0;
    end else if (gap_q >= SEQ_W'(samples_q)) begin
      zero_samples = samples_q;
    end else begin
      zero_samples = CUT_LEN_W'(gap_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == COPY_PLACE) begin
      slot_base_q <= MEM_ADDR_W'({ctrl_copy_cutout_base, PAGE_BEAT_SHIFT'(0)}) +
                     MEM_ADDR_W'({slot_product_q, PAGE_BEAT_SHIFT'(0)});
      total_q <= BEATS_W'(samples_q) << SPEC_SHIFT;
      prefix_q <= BEATS_W'(zero_samples) << SPEC_SHIFT;
    end
  end

  // Watch the epoch and the ring writer
  assign epoch_moved = !ring_started_q || restarted_q;
  assign behind = !epoch_changed_q && (ret_left_q != '0) && ($signed(
      ret_sample_q - ring_valid_from_q
  ) < 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_changed_q <= 1'b0;
      incomplete_q <= 1'b0;
    end else if (ctrl_all_clear || start || (state_q == COPY_RUN)) begin
      if (ctrl_all_clear || start) begin
        epoch_changed_q <= 1'b0;
        incomplete_q <= 1'b0;
      end else begin
        epoch_changed_q <= epoch_changed_q || epoch_moved;
        incomplete_q <= incomplete_q || cur_q.stale || behind ||
                        (epoch_moved && (ret_left_q != '0)) || (buf_push && ret_zero);
      end
    end
  end

  // Count the cycles spent waiting on a durable position that does not move.
  // The count holds under halt, because the ring writer is halted as well.
  assign durable_moved = (state_q == COPY_RUN) && (ring_durable_q != durable_seen_q);
  assign waiting = (state_q == COPY_RUN) && prep_valid_q && !durable_ok && !stopped &&
                   !ctrl_all_halt;

  always_ff @(posedge clk) begin
    if ((state_q == COPY_PLACE) || durable_moved) begin
      durable_seen_q <= ring_durable_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (ctrl_all_clear || start || durable_moved || waiting) begin
      wait_q <= (ctrl_all_clear || start || durable_moved) ? '0 : wait_q + 1'b1;
    end
  end

  // Give up the rest of the span once the wait reaches its limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out_q <= 1'b0;
    end else if (ctrl_all_clear || start || (wait_q == WAIT_LIMIT)) begin
      timed_out_q <= !ctrl_all_clear && !start;
    end
  end

  assign stopped = epoch_changed_q || timed_out_q;

  // Cut the read span into chunks that end on a burst boundary. Only a chunk
  // that reaches the boundary carries into the upper bits, and their
  // increment is formed from the register beside the chunk size.
  assign chunk   = (CUT_LEN_W'(to_boundary) < rd_left_q) ? to_boundary : CHUNK_W'(rd_left_q);

  if (CHUNK_SHIFT > 0) begin : g_chunk_align
    logic [SEQ_W-CHUNK_SHIFT-1:0] upper;
    logic [CHUNK_SHIFT-1:0] low_sum;

    assign to_boundary = CHUNK_W'(CHUNK_SAMPLES) - CHUNK_W'(rd_next_q[CHUNK_SHIFT-1:0]);
    assign upper = rd_next_q[SEQ_W-1:CHUNK_SHIFT];
    assign low_sum = CHUNK_SHIFT'(CHUNK_W'(rd_next_q[CHUNK_SHIFT-1:0]) + chunk);
    assign chunk_end = {(chunk == to_boundary) ? upper + 1'b1 : upper, low_sum};
  end else begin : g_chunk_one
    assign to_boundary = CHUNK_W'(1);
    assign chunk_end   = rd_next_q + 1'b1;
  end
  assign prepare = (state_q == COPY_RUN) && !prep_valid_q && !req_valid_q && (rd_left_q != '0) &&
                   !stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
    end else if (ctrl_all_clear || prepare || issue || (prep_valid_q && stopped)) begin
      prep_valid_q <= prepare && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (prepare) begin
      prep_chunk_q <= chunk;
      prep_end_q   <= chunk_end;
      prep_addr_q  <= ring_base_q + (MEM_ADDR_W'(rd_next_q[HIST_W-1:0]) << SPEC_SHIFT);
    end
  end

  // Issue a chunk once it is durable and the buffer has room for it
  assign durable_ok = $signed(ring_durable_q - prep_end_q) >= 0;
  assign room_ok = BEATS_W'(reserved_q) + (BEATS_W'(prep_chunk_q) << SPEC_SHIFT) <=
                   BEATS_W'(BUF_BEATS);
  assign issue = prep_valid_q && !req_valid_q && !ctrl_all_halt && !stopped && durable_ok &&
                 room_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (ctrl_all_clear || issue || (req_valid_q && mm_copy_rd_ready)) begin
      req_valid_q <= issue && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q.addr <= prep_addr_q;
      req_q.len  <= MM_REQ_LEN_W'((BEATS_W'(prep_chunk_q) << SPEC_SHIFT) - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_next_q <= '0;
      rd_left_q <= '0;
      issued_q  <= '0;
    end else if (ctrl_all_clear || (state_q == COPY_PLACE) || issue) begin
      if (ctrl_all_clear) begin
        rd_left_q <= '0;
        issued_q  <= '0;
      end else if (state_q == COPY_PLACE) begin
        rd_next_q <= cur_q.first + SEQ_W'(zero_samples);
        rd_left_q <= samples_q - zero_samples;
        issued_q  <= '0;
      end else begin
        rd_next_q <= prep_end_q;
        rd_left_q <= rd_left_q - CUT_LEN_W'(prep_chunk_q);
        issued_q  <= issued_q + (BEATS_W'(prep_chunk_q) << SPEC_SHIFT);
      end
    end
  end

  // Count beats requested and not yet returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ctrl_all_clear || issue || mm_copy_rd_valid) begin
      if (ctrl_all_clear) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + (issue ? BEATS_W'(prep_chunk_q) << SPEC_SHIFT : '0) -
                         BEATS_W'(mm_copy_rd_valid);
      end
    end
  end

  // Reserve buffer room at issue and give it back as beats leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (ctrl_all_clear || issue || buf_pop) begin
      if (ctrl_all_clear) begin
        reserved_q <= '0;
      end else begin
        reserved_q <= reserved_q + (issue ? CUT_BUF_LEVEL_W'(prep_chunk_q) << SPEC_SHIFT : '0) -
                      CUT_BUF_LEVEL_W'(buf_pop);
      end
    end
  end

  // Register each returned beat with its sample
  assign returned = mm_copy_rd_valid;
  assign ret_last_beat = ret_beat_q == (SPEC_SHIFT + 1)'(SPEC_BEATS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else if (ctrl_all_clear || returned || ret_valid_q) begin
      ret_valid_q <= returned && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (returned) begin
      ret_data_q <= mm_copy_rd_data.data;
      ret_beat_sample_q <= ret_sample_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_sample_q <= '0;
      ret_beat_q   <= '0;
      ret_left_q   <= '0;
    end else if (ctrl_all_clear || (state_q == COPY_PLACE) || returned) begin
      if (ctrl_all_clear) begin
        ret_beat_q <= '0;
        ret_left_q <= '0;
      end else if (state_q == COPY_PLACE) begin
        ret_sample_q <= cur_q.first + SEQ_W'(zero_samples);
        ret_beat_q   <= '0;
        ret_left_q   <= samples_q - zero_samples;
      end else begin
        ret_beat_q <= ret_last_beat ? '0 : ret_beat_q + 1'b1;
        if (ret_last_beat) begin
          ret_sample_q <= ret_sample_q + 1'b1;
          ret_left_q   <= ret_left_q - 1'b1;
        end
      end
    end
  end

  // Turn overwritten samples and samples of a later epoch into zeros
  assign ret_zero = epoch_changed_q || ($signed(ret_beat_sample_q - ring_valid_from_q) < 0);
  assign buf_push = ret_valid_q;
  assign buf_in   = ret_zero ? '0 : ret_data_q;

  mfrb_cq_fifo #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(BUF_BEATS)
  ) u_buf (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctrl_all_clear),
    .in_valid (buf_push),
    .in_ready (buf_ready_unused),
    .in_data  (buf_in),
    .out_valid(buf_valid),
    .out_ready(buf_pop),
    .out_data (buf_out),
    .level    (buf_level_unused)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else if (ctrl_all_clear || (state_q == COPY_PLACE) || buf_push) begin
      pushed_q <= (ctrl_all_clear || (state_q == COPY_PLACE)) ? '0 : pushed_q + 1'b1;
    end
  end

  // Beats ready for the slot: the zero prefix, the returned beats and, once
  // the epoch has moved or the wait timed out and every read has returned,
  // the rest as zeros
  always_comb begin
    avail = prefix_q + pushed_q;
    if (stopped && (outstanding_q == '0) && !ret_valid_q && !req_valid_q) begin
      avail = total_q;
    end
  end

  // Write the slot in aligned groups of up to 16 beats, each started only
  // when all of its beats are at hand, so the write combiner sees full bursts
  assign group_start = (state_q == COPY_RUN) && !group_active_q && (group_end_q != wr_next_q) &&
                       !ctrl_all_halt && (avail >= group_end_q);
  assign beat_zero = (wr_next_q < prefix_q) || (wr_next_q >= prefix_q + issued_q);
  assign beat_load = group_active_q && (!wr_valid_q || mm_copy_wr_ready) && (beat_zero || buf_valid);
  assign buf_pop = beat_load && !beat_zero;
  assign beat_last = (wr_next_q + 1'b1) == group_end_q;
  assign group_next = ((total_q - group_end_q) > GROUP_BEATS) ? group_end_q + GROUP_BEATS : total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_active_q <= 1'b0;
    end else if (ctrl_all_clear || group_start || (beat_load && beat_last)) begin
      group_active_q <= group_start && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_next_q   <= '0;
      group_end_q <= '0;
    end else if (ctrl_all_clear || (state_q == COPY_PLACE) || beat_load ||
                 ((state_q == COPY_RUN) && (group_end_q == wr_next_q) && !group_active_q)) begin
      if (ctrl_all_clear) begin
        wr_next_q   <= '0;
        group_end_q <= '0;
      end else if (state_q == COPY_PLACE) begin
        wr_next_q   <= '0;
        group_end_q <= '0;
      end else if (beat_load) begin
        wr_next_q <= wr_next_q + 1'b1;
      end else begin
        group_end_q <= group_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else if (ctrl_all_clear || beat_load || (wr_valid_q && mm_copy_wr_ready)) begin
      wr_valid_q <= beat_load && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      wr_beat_q.addr <= slot_base_q + MEM_ADDR_W'(wr_next_q);
      wr_beat_q.data <= beat_zero ? '0 : buf_out;
      wr_beat_q.strb <= '1;
      wr_beat_q.mark <= (wr_next_q + 1'b1) == total_q;
    end
  end

  // Send the completion record
  assign load_record = (state_q == COPY_REPORT) && !out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (ctrl_all_clear || load_record || (out_valid_q && out_copy_ready)) begin
      out_valid_q <= load_record && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (load_record) begin
      out_record_q <= '0;
      out_record_q.head.kind <= REC_CUTOUT;
      out_record_q.head.beam <= 8'(cur_q.beam);
      out_record_q.head.seq <= peak_q;
      if (timed_out_q) begin
        out_record_q.status <= CUT_TIMED_OUT;
      end else begin
        out_record_q.status <= incomplete_q ? CUT_INCOMPLETE : CUT_COMPLETE;
      end
      out_record_q.slot <= cur_q.slot;
      out_record_q.span_start <= cur_q.first;
      out_record_q.span_len <= cur_q.len;
      out_record_q.bytes <= 32'(samples_q) << CHAN_W;
    end
  end

  assign copy_mm_rd_valid = req_valid_q;
  assign copy_mm_rd_req = req_q;
  assign copy_mm_wr_valid = wr_valid_q;
  assign copy_mm_wr_beat = wr_beat_q;
  assign copy_out_valid = out_valid_q;
  assign copy_out_record = out_record_q;

  // Report the oldest sample still to be read
  assign copy_oldest_valid = (state_q == COPY_RUN) && (ret_left_q != '0) && !stopped;
  assign copy_oldest_beam = cur_q.beam;
  assign copy_oldest_seq = ret_sample_q;
  assign copy_buf_reserved = reserved_q;
  assign copy_incomplete = incomplete_q;

  // Idle when no memory work is open
  assign copy_idle = !req_valid_q && (outstanding_q == '0) && !ret_valid_q && !group_active_q &&
                     !wr_valid_q && (state_q != COPY_WAIT_DONE);

endmodule
