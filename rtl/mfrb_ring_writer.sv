// Input ring writer

module mfrb_ring_writer
  import mfrb_pkg::*;
(
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  input  logic                                                    ctrl_all_halt,
  input  logic                                                    ctrl_all_clear,
  input  logic        [    PAGE_W-1:0]                            ctrl_rw_hist_base,
  input  logic        [    PAGE_W-1:0]                            ctrl_rw_p1_base,
  input  logic        [    PAGE_W-1:0]                            ctrl_rw_p2_base,
  input  logic        [NUM_PASSES-1:0]                            dec_rw_valid,
  input  dec_beat_t   [NUM_PASSES-1:0]                            dec_rw_beat,
  output logic        [NUM_PASSES-1:0]                            rw_dec_ready,
  output logic                                                    rw_mm_wr_valid,
  output mm_wr_beat_t                                             rw_mm_wr_beat,
  output logic                                                    rw_mm_wr_fill,
  input  logic                                                    mm_rw_wr_ready,
  input  logic                                                    mm_rw_wr_done,
  input  logic                                                    mm_rw_wr_done_err,
  output ring_state_t [ NUM_BEAMS-1:0][NUM_PASSES-1:0]            rw_all_ring_state,
  input  logic        [ NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest,
  input  logic        [ NUM_BEAMS-1:0][NUM_PASSES-1:0]            rd_rw_oldest_valid,
  output logic                                                    rw_trl_gap_valid,
  output logic        [    BEAM_W-1:0]                            rw_trl_gap_beam,
  output logic        [     SEQ_W-1:0]                            rw_trl_gap_seq,
  output logic        [     SEQ_W-1:0]                            rw_trl_gap_next,
  output logic                                                    rw_ctrl_overrun,
  output logic                                                    rw_ctrl_idle
);

  localparam int unsigned SPEC_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1;
  localparam int unsigned ENTRY_W = PASS_W + BEAM_W;
  localparam int unsigned NUM_ENTRIES = NUM_PASSES * NUM_BEAMS;
  localparam int unsigned LIVE_CNT_W = 8;

  // A reader that waits on the floor may still read the block before the one
  // that holds it and the input overlap before that block
  localparam int unsigned HOLD_MARGIN = 2 * BLOCK_LEN + mfrb_fdmt_tab_pkg::INPUT_OVERLAP;

  // Packer outputs
  logic     [ NUM_PASSES-1:0]                             pack_trk_resync;
  logic     [ NUM_PASSES-1:0]                             pack_trk_live;
  logic     [ NUM_PASSES-1:0]                             pack_trk_gap;
  logic     [ NUM_PASSES-1:0]                             pack_trk_queue;
  logic     [ NUM_PASSES-1:0][     BEAM_W-1:0]            pack_trk_beam;
  logic     [ NUM_PASSES-1:0][      SEQ_W-1:0]            pack_trk_seq;
  logic     [ NUM_PASSES-1:0][      SEQ_W-1:0]            pack_trk_next;
  logic     [ NUM_PASSES-1:0][      GAP_W-1:0]            pack_trk_count;
  logic     [ NUM_PASSES-1:0]                             pack_trk_cancel;
  logic     [ NUM_PASSES-1:0][     BEAM_W-1:0]            pack_trk_cancel_beam;
  logic     [ NUM_PASSES-1:0]                             pack_iss_sample;
  logic     [ NUM_PASSES-1:0]                             pack_iss_valid;
  logic     [ NUM_PASSES-1:0][ AXI_DATA_W-1:0]            pack_iss_data;
  logic     [ NUM_PASSES-1:0][     BEAM_W-1:0]            pack_iss_beam;
  logic     [ NUM_PASSES-1:0][      SEQ_W-1:0]            pack_iss_seq;
  logic     [ NUM_PASSES-1:0][SPEC_BEAT_W-1:0]            pack_iss_index;
  logic     [ NUM_PASSES-1:0]                             pack_iss_last;
  logic     [ NUM_PASSES-1:0]                             iss_pack_pop;
  logic     [ NUM_PASSES-1:0]                             pack_wr_take;
  fe_desc_t [ NUM_PASSES-1:0]                             pack_wr_desc;
  logic     [ NUM_PASSES-1:0]                             pack_wr_buffered;
  logic     [ NUM_PASSES-1:0]                             pack_wr_idle;
  logic                                                   wr_pack_drop;

  // Overflow gap queues
  logic     [ NUM_PASSES-1:0]                             pack_gapq_push;
  logic     [ NUM_PASSES-1:0]                             gapq_pack_room;
  logic     [ NUM_PASSES-1:0]                             gapq_trk_take;
  logic     [ NUM_PASSES-1:0][     BEAM_W-1:0]            gapq_trk_beam;
  logic     [ NUM_PASSES-1:0][      SEQ_W-1:0]            gapq_trk_seq;
  logic     [ NUM_PASSES-1:0][      SEQ_W-1:0]            gapq_trk_next;
  logic     [ NUM_PASSES-1:0][      GAP_W-1:0]            gapq_trk_count;
  logic     [ NUM_PASSES-1:0]                             gapq_fill_urgent;
  logic     [ NUM_PASSES-1:0][     BEAM_W-1:0]            gapq_fill_urgent_beam;
  logic     [ NUM_PASSES-1:0]                             gapq_wr_empty;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_gapq_active;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_gapq_skip;

  // Fill engine
  logic                                                   fill_iss_valid;
  logic     [    ENTRY_W-1:0]                             fill_iss_entry;
  logic     [      SEQ_W-1:0]                             fill_iss_seq;
  logic                                                   iss_fill_take;
  logic                                                   fill_trk_take;
  logic                                                   fill_wr_busy;

  // Issue and completion
  logic                                                   iss_trk_raise;
  logic     [     PASS_W-1:0]                             iss_trk_pass;
  logic     [     BEAM_W-1:0]                             iss_trk_beam;
  logic     [      SEQ_W-1:0]                             iss_trk_cand;
  logic                                                   cmp_trk_done;
  logic     [     PASS_W-1:0]                             cmp_trk_pass;
  logic     [     BEAM_W-1:0]                             cmp_trk_beam;
  logic                                                   cmp_trk_live;
  logic     [      SEQ_W-1:0]                             cmp_trk_next;
  logic     [     PASS_W-1:0]                             iss_out_pass;
  logic     [     BEAM_W-1:0]                             iss_out_beam;
  logic     [      SEQ_W-1:0]                             iss_out_seq;
  logic     [SPEC_BEAT_W-1:0]                             iss_out_index;
  logic                                                   iss_out_live;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0][SEQ_W-1:0] trk_iss_valid_from;
  logic                                                   iss_wr_busy;
  logic                                                   iss_wr_pending;
  logic                                                   iss_wr_drop;

  // Tracker outputs by entry
  logic     [NUM_ENTRIES-1:0]                             trk_fill_active;
  logic     [NUM_ENTRIES-1:0]                             trk_fill_cancel;
  logic     [NUM_ENTRIES-1:0][      GAP_W-1:0]            trk_fill_left;
  logic     [NUM_ENTRIES-1:0][      SEQ_W-1:0]            trk_fill_hi;
  logic     [NUM_ENTRIES-1:0][      GAP_W-1:0]            trk_gap_room;
  logic     [NUM_ENTRIES-1:0]                             trk_quiet;
  logic     [NUM_ENTRIES-1:0]                             trk_overrun;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0][GAP_W-1:0] trk_pack_gap_room;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_pack_quiet;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_pack_queued;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_pack_hold;
  logic     [NUM_ENTRIES-1:0]                             trk_fill_hold;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0][      1:0] trk_restarts;
  logic     [ NUM_PASSES-1:0][  NUM_BEAMS-1:0]            trk_filling;
  logic                                                   done_err_unused;

  // Drop the input while halted, from the issue stage's flop
  assign wr_pack_drop = iss_wr_drop;

  // One packer per pass
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pack
    mfrb_ring_pack #(
      .PASS(pass)
    ) u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_all_clear      (ctrl_all_clear),
      .wr_pack_drop        (wr_pack_drop),
      .dec_rw_valid        (dec_rw_valid[pass]),
      .dec_rw_beat         (dec_rw_beat[pass]),
      .rw_dec_ready        (rw_dec_ready[pass]),
      .trk_pack_gap_room   (trk_pack_gap_room[pass]),
      .trk_pack_quiet      (trk_pack_quiet[pass]),
      .trk_pack_queued     (trk_pack_queued[pass]),
      .trk_pack_hold       (trk_pack_hold[pass]),
      .gapq_pack_room      (gapq_pack_room[pass]),
      .pack_trk_resync     (pack_trk_resync[pass]),
      .pack_trk_live       (pack_trk_live[pass]),
      .pack_trk_gap        (pack_trk_gap[pass]),
      .pack_trk_queue      (pack_trk_queue[pass]),
      .pack_trk_beam       (pack_trk_beam[pass]),
      .pack_trk_seq        (pack_trk_seq[pass]),
      .pack_trk_next       (pack_trk_next[pass]),
      .pack_trk_count      (pack_trk_count[pass]),
      .pack_trk_cancel     (pack_trk_cancel[pass]),
      .pack_trk_cancel_beam(pack_trk_cancel_beam[pass]),
      .pack_iss_sample     (pack_iss_sample[pass]),
      .pack_iss_valid      (pack_iss_valid[pass]),
      .pack_iss_data       (pack_iss_data[pass]),
      .pack_iss_beam       (pack_iss_beam[pass]),
      .pack_iss_seq        (pack_iss_seq[pass]),
      .pack_iss_index      (pack_iss_index[pass]),
      .pack_iss_last       (pack_iss_last[pass]),
      .iss_pack_pop        (iss_pack_pop[pass]),
      .pack_wr_take        (pack_wr_take[pass]),
      .pack_wr_desc        (pack_wr_desc[pass]),
      .pack_wr_buffered    (pack_wr_buffered[pass]),
      .pack_wr_idle        (pack_wr_idle[pass])
    );

    // Push the gaps that the packer sends to the queue
    assign pack_gapq_push[pass] = pack_trk_gap[pass] && pack_trk_queue[pass];

    mfrb_ring_gapq #(
      .PASS(pass)
    ) u_gapq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_clear       (ctrl_all_clear),
      .pack_gapq_push       (pack_gapq_push[pass]),
      .pack_gapq_beam       (pack_trk_beam[pass]),
      .pack_gapq_seq        (pack_trk_seq[pass]),
      .pack_gapq_count      (pack_trk_count[pass]),
      .gapq_pack_room       (gapq_pack_room[pass]),
      .trk_gapq_active      (trk_gapq_active[pass]),
      .trk_gapq_skip        (trk_gapq_skip[pass]),
      .gapq_trk_take        (gapq_trk_take[pass]),
      .gapq_trk_beam        (gapq_trk_beam[pass]),
      .gapq_trk_seq         (gapq_trk_seq[pass]),
      .gapq_trk_next        (gapq_trk_next[pass]),
      .gapq_trk_count       (gapq_trk_count[pass]),
      .gapq_fill_urgent     (gapq_fill_urgent[pass]),
      .gapq_fill_urgent_beam(gapq_fill_urgent_beam[pass]),
      .gapq_wr_empty        (gapq_wr_empty[pass])
    );
  end

  // Gap fill
  mfrb_ring_fill u_fill (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_all_clear       (ctrl_all_clear),
    .ctrl_all_halt        (ctrl_all_halt),
    .trk_fill_active      (trk_fill_active),
    .trk_fill_cancel      (trk_fill_cancel),
    .trk_fill_left        (trk_fill_left),
    .trk_fill_hi          (trk_fill_hi),
    .trk_fill_hold        (trk_fill_hold),
    .gapq_fill_urgent     (gapq_fill_urgent),
    .gapq_fill_urgent_beam(gapq_fill_urgent_beam),
    .fill_iss_valid       (fill_iss_valid),
    .fill_iss_entry       (fill_iss_entry),
    .fill_iss_seq         (fill_iss_seq),
    .iss_fill_take        (iss_fill_take),
    .fill_trk_take        (fill_trk_take),
    .fill_wr_busy         (fill_wr_busy)
  );

  // Memory writes and completions
  mfrb_ring_issue u_issue (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_rw_hist_base (ctrl_rw_hist_base),
    .ctrl_rw_p1_base   (ctrl_rw_p1_base),
    .ctrl_rw_p2_base   (ctrl_rw_p2_base),
    .pack_iss_sample   (pack_iss_sample),
    .pack_iss_valid    (pack_iss_valid),
    .pack_iss_data     (pack_iss_data),
    .pack_iss_beam     (pack_iss_beam),
    .pack_iss_seq      (pack_iss_seq),
    .pack_iss_index    (pack_iss_index),
    .pack_iss_last     (pack_iss_last),
    .iss_pack_pop      (iss_pack_pop),
    .fill_iss_valid    (fill_iss_valid),
    .fill_iss_entry    (fill_iss_entry),
    .fill_iss_seq      (fill_iss_seq),
    .iss_fill_take     (iss_fill_take),
    .trk_iss_valid_from(trk_iss_valid_from),
    .rw_mm_wr_valid    (rw_mm_wr_valid),
    .rw_mm_wr_beat     (rw_mm_wr_beat),
    .mm_rw_wr_ready    (mm_rw_wr_ready),
    .mm_rw_wr_done     (mm_rw_wr_done),
    .iss_trk_raise     (iss_trk_raise),
    .iss_trk_pass      (iss_trk_pass),
    .iss_trk_beam      (iss_trk_beam),
    .iss_trk_cand      (iss_trk_cand),
    .cmp_trk_done      (cmp_trk_done),
    .cmp_trk_pass      (cmp_trk_pass),
    .cmp_trk_beam      (cmp_trk_beam),
    .cmp_trk_live      (cmp_trk_live),
    .cmp_trk_next      (cmp_trk_next),
    .iss_out_pass      (iss_out_pass),
    .iss_out_beam      (iss_out_beam),
    .iss_out_seq       (iss_out_seq),
    .iss_out_index     (iss_out_index),
    .iss_out_live      (iss_out_live),
    .iss_wr_busy       (iss_wr_busy),
    .iss_wr_pending    (iss_wr_pending),
    .iss_wr_drop       (iss_wr_drop)
  );

  // Positions of every beam and pass
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
    for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
      localparam logic [PASS_W-1:0] PASS_ID = PASS_W'(pass);
      localparam logic [BEAM_W-1:0] BEAM_ID = BEAM_W'(beam);
      localparam int unsigned ENTRY = pass * NUM_BEAMS + beam;
      localparam int unsigned POS_W = SEQ_W - pass;
      localparam int unsigned DEPTH = (pass == 0) ? HIST_DEPTH : DEC_DEPTH;

      logic             pack_hit;
      logic             queue_hit;
      logic             fill_hit;
      logic             raise_hit;
      logic             done_hit;
      logic [POS_W-1:0] epoch;
      logic [POS_W-1:0] durable;
      logic [POS_W-1:0] valid_from;
      logic [POS_W-1:0] fill_hi;
      logic [POS_W-1:0] floor;
      logic [SEQ_W-1:0] lowest;
      logic [POS_W-1:0] floor_q;

      // Decode the events of this entry
      assign pack_hit  = pack_trk_beam[pass] == BEAM_ID;
      assign queue_hit = gapq_trk_take[pass] && (gapq_trk_beam[pass] == BEAM_ID);
      assign fill_hit  = fill_trk_take && (fill_iss_entry == ENTRY_W'({PASS_ID, BEAM_ID}));
      assign raise_hit = iss_trk_raise && (iss_trk_pass == PASS_ID) && (iss_trk_beam == BEAM_ID);
      assign done_hit  = cmp_trk_done && (cmp_trk_pass == PASS_ID) && (cmp_trk_beam == BEAM_ID);

      // Find the floor, the lowest durable full-rate sample of this pass and
      // of the other passes of the beam that have gaps to fill. The scheduler
      // takes a beam's blocks in key order across the passes, so a reader
      // also waits on the slowest other pass. A pass without fills keeps up
      // with the input and is left out, and so are the other passes while the
      // beam's passes are in different epochs.
      always_comb begin
        lowest = SEQ_W'(durable) << pass;
        for (int other = 0; other < NUM_PASSES; other++) begin
          logic [SEQ_W-1:0] other_full;

          other_full = rw_all_ring_state[beam][other].durable << other;
          if ((other != pass) && trk_filling[other][beam] &&
              (trk_restarts[other][beam] == trk_restarts[pass][beam]) &&
              seq_before(other_full, lowest)) begin
            lowest = other_full;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          floor_q <= '0;
        end else if (ctrl_all_clear) begin
          floor_q <= '0;
        end else begin
          floor_q <= POS_W'(lowest >> pass);
        end
      end

      assign floor = floor_q;

      // Hold pass positions at their own width, so every add wraps at 2^(SEQ_W-pass)
      mfrb_ring_track #(
        .POS_W   (POS_W),
        .CNT_W   (LIVE_CNT_W),
        .FILL_W  (GAP_W),
        .FILL_MAX(GAP_MAX >> pass),
        .QUEUE_W (GAP_QUEUE_W),
        .LEAD_MAX(DEPTH - HOLD_MARGIN)
      ) u_track (
        .clk                (clk),
        .rst_n              (rst_n),
        .ctrl_all_clear     (ctrl_all_clear),
        .pack_trk_resync    (pack_trk_resync[pass] && pack_hit),
        .pack_trk_live      (pack_trk_live[pass] && pack_hit),
        .pack_trk_gap       (pack_trk_gap[pass] && pack_hit),
        .pack_trk_queue     (pack_trk_queue[pass]),
        .pack_trk_seq       (pack_trk_seq[pass][POS_W-1:0]),
        .pack_trk_next      (pack_trk_next[pass][POS_W-1:0]),
        .pack_trk_count     (pack_trk_count[pass]),
        .pack_trk_cancel    (pack_trk_cancel[pass] && (pack_trk_cancel_beam[pass] == BEAM_ID)),
        .gapq_trk_take      (queue_hit),
        .gapq_trk_seq       (gapq_trk_seq[pass][POS_W-1:0]),
        .gapq_trk_next      (gapq_trk_next[pass][POS_W-1:0]),
        .gapq_trk_count     (gapq_trk_count[pass]),
        .fill_trk_take      (fill_hit),
        .iss_trk_raise      (raise_hit),
        .iss_trk_cand       (iss_trk_cand[POS_W-1:0]),
        .cmp_trk_done       (done_hit),
        .cmp_trk_live       (cmp_trk_live),
        .cmp_trk_next       (cmp_trk_next[POS_W-1:0]),
        .rd_trk_oldest_valid(rd_rw_oldest_valid[beam][pass]),
        .rd_trk_oldest      (rd_rw_oldest[beam][pass][POS_W-1:0]),
        .wr_trk_floor       (floor),
        .trk_started        (rw_all_ring_state[beam][pass].started),
        .trk_generation     (rw_all_ring_state[beam][pass].generation),
        .trk_restarts       (trk_restarts[pass][beam]),
        .trk_epoch          (epoch),
        .trk_durable        (durable),
        .trk_valid_from     (valid_from),
        .trk_fill_active    (trk_fill_active[ENTRY]),
        .trk_fill_cancel    (trk_fill_cancel[ENTRY]),
        .trk_fill_left      (trk_fill_left[ENTRY]),
        .trk_fill_hi        (fill_hi),
        .trk_gap_room       (trk_gap_room[ENTRY]),
        .trk_quiet          (trk_quiet[ENTRY]),
        .trk_queued         (trk_pack_queued[pass][beam]),
        .trk_skip           (trk_gapq_skip[pass][beam]),
        .trk_hold           (trk_pack_hold[pass][beam]),
        .trk_fill_hold      (trk_fill_hold[ENTRY]),
        .trk_filling        (trk_filling[pass][beam]),
        .trk_overrun        (trk_overrun[ENTRY])
      );

      assign rw_all_ring_state[beam][pass].epoch = SEQ_W'(epoch);
      assign rw_all_ring_state[beam][pass].durable = SEQ_W'(durable);
      assign rw_all_ring_state[beam][pass].valid_from = SEQ_W'(valid_from);
      assign trk_fill_hi[ENTRY] = SEQ_W'(fill_hi);
      assign trk_pack_gap_room[pass][beam] = trk_gap_room[ENTRY];
      assign trk_pack_quiet[pass][beam] = trk_quiet[ENTRY];
      assign trk_gapq_active[pass][beam] = trk_fill_active[ENTRY];
      assign trk_iss_valid_from[pass][beam] = rw_all_ring_state[beam][pass].valid_from;
    end
  end

  // At most one sample raises valid_from in a cycle
  assign rw_ctrl_overrun = |trk_overrun;

  // Mark gap-fill beats, which the memory manager ranks below the cut-out credit
  assign rw_mm_wr_fill = rw_mm_wr_valid && !iss_out_live;

  // A failed write is counted by the memory manager and still completes the sample
  assign done_err_unused = mm_rw_wr_done_err || (|iss_out_index) ||
                           (|iss_out_pass) || (|iss_out_beam) || (|iss_out_seq) ||
                           (|pack_wr_take) || (|pack_wr_desc);

  // Nothing in flight or buffered, and while halted nothing more will start.
  // The input buffers count even while halted, because the clear does not
  // empty them.
  assign rw_ctrl_idle = !iss_wr_busy && !iss_wr_pending && !(|pack_wr_buffered) &&
                        (ctrl_all_halt || ((&pack_wr_idle) && (&gapq_wr_empty) && !fill_wr_busy &&
                                           !(|trk_fill_active)));

  // Tell the trial unit of every full-rate gap as it is accepted
  assign rw_trl_gap_valid = pack_trk_gap[0];
  assign rw_trl_gap_beam = pack_trk_beam[0];
  assign rw_trl_gap_seq = pack_trk_seq[0];
  assign rw_trl_gap_next = pack_trk_next[0];

endmodule
