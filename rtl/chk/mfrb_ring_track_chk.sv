// Ring tracker checker

module mfrb_ring_track_chk #(
  parameter int unsigned POS_W   = 48,
  parameter int unsigned FILL_W  = 11,
  parameter int unsigned QUEUE_W = 11,
  parameter int unsigned LEAD_MAX = 16317
) (
  input logic               clk,
  input logic               rst_n,
  input logic               ctrl_all_clear,
  input logic               pack_trk_resync,
  input logic               pack_trk_live,
  input logic               pack_trk_gap,
  input logic               pack_trk_queue,
  input logic [  POS_W-1:0] pack_trk_seq,
  input logic [  POS_W-1:0] pack_trk_next,
  input logic [ FILL_W-1:0] pack_trk_count,
  input logic               pack_trk_cancel,
  input logic               gapq_trk_take,
  input logic [  POS_W-1:0] gapq_trk_seq,
  input logic [ FILL_W-1:0] gapq_trk_count,
  input logic               fill_trk_take,
  input logic               iss_trk_raise,
  input logic [  POS_W-1:0] iss_trk_cand,
  input logic               cmp_trk_done,
  input logic               cmp_trk_live,
  input logic [  POS_W-1:0] cmp_trk_next,
  input logic               rd_trk_oldest_valid,
  input logic [  POS_W-1:0] rd_trk_oldest,
  input logic [  POS_W-1:0] wr_trk_floor,
  input logic               trk_started,
  input logic               trk_generation,
  input logic [  POS_W-1:0] trk_epoch,
  input logic [  POS_W-1:0] trk_durable,
  input logic [  POS_W-1:0] trk_valid_from,
  input logic               trk_fill_active,
  input logic               trk_fill_cancel,
  input logic [ FILL_W-1:0] trk_fill_left,
  input logic [  POS_W-1:0] trk_fill_hi,
  input logic [ FILL_W-1:0] trk_gap_room,
  input logic               trk_quiet,
  input logic               trk_overrun,
  input logic               pend_any,
  input logic               pend_full,
  input logic               gap_pend,
  input logic               tail_q,
  input logic               trk_queued,
  input logic               trk_skip,
  input logic               trk_hold,
  input logic               queue_take,
  input logic               queue_start,
  input logic               queue_flush,
  input logic [QUEUE_W-1:0] queue_count_q,
  input logic [QUEUE_W-1:0] queue_skip_q,
  input logic               queue_any_q
);

  localparam logic [POS_W-1:0] HALF = POS_W'(1) << (POS_W - 1);
  localparam int unsigned COUNT_W = 32;

  typedef struct packed {
    logic [POS_W-1:0]  seq;
    logic [FILL_W-1:0] count;
  } queued_gap_t;

  logic              raised_now;
  logic [ POS_W-1:0] ahead;
  logic [ POS_W-1:0] cand_ahead;
  logic              checked_q;
  logic              moved_guard_q;
  logic [ POS_W-1:0] valid_from_q;
  logic              expect_q;
  logic [ POS_W-1:0] known_q;
  logic [FILL_W-1:0] room_q;
  logic              open_q;
  logic              quiet_expect_q;
  logic              queued_expect_q;
  logic              skip_expect_q;
  queued_gap_t       queued                [$];
  logic              flush;
  logic              fill_done;
  logic [COUNT_W-1:0] leftover_q;
  logic [COUNT_W-1:0] queued_size_q;
  queued_gap_t       front_q;
  logic [ POS_W-1:0] queue_fill_next_q;
  logic [FILL_W-1:0] queue_fill_left_q;
  logic [COUNT_W-1:0] live_out_q;
  logic [COUNT_W-1:0] fill_out_q;
  logic [COUNT_W-1:0] owed_q;
  logic              cancelled_q;
  logic              fill_busy;
  logic              fill_open_q;
  logic              queue_fill_open_q;

  // Keep explicit previous values, because the tracker sits in a generate
  // loop and $past there reads the first instance
  assign raised_now = moved_guard_q && (trk_valid_from != valid_from_q);
  assign ahead = trk_valid_from - rd_trk_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      moved_guard_q <= 1'b0;
      valid_from_q <= '0;
      expect_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      moved_guard_q <= !pack_trk_resync && !ctrl_all_clear;
      valid_from_q <= trk_valid_from;
      expect_q <= raised_now && !ctrl_all_clear && rd_trk_oldest_valid && (ahead != '0) &&
          (ahead < HALF);
    end
  end

  // Follow one past the newest sample handed to the writer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (ctrl_all_clear) begin
      known_q <= '0;
    end else if (pack_trk_resync) begin
      known_q <= pack_trk_seq;
    end else if (pack_trk_live || pack_trk_gap) begin
      known_q <= pack_trk_next;
    end
  end

  // Follow the beam's queued gaps, leftovers, fills and writes in flight.
  // A resync, or a cancel while gaps are queued, turns every queued gap into
  // a leftover, together with a gap pushed and a head taken in that cycle.
  assign flush = pack_trk_resync || (pack_trk_cancel && (queued_size_q != '0));
  assign fill_done = cmp_trk_done && !cmp_trk_live;

  // A fill is busy while a sample is in flight, or owed and not cancelled
  assign fill_busy = (fill_out_q != '0) || ((owed_q != '0) && !cancelled_q);

  always_ff @(posedge clk or negedge rst_n) begin
    logic [COUNT_W-1:0] leftover;
    logic [ POS_W-1:0] fill_next;
    logic [FILL_W-1:0] fill_left;
    logic [COUNT_W-1:0] owed;
    logic [COUNT_W-1:0] fill_out;
    logic               cancelled;
    logic               taken_from_queue;
    logic               fill_end;
    queued_gap_t        entry;

    if (!rst_n || ctrl_all_clear) begin
      queued.delete();
      leftover_q <= '0;
      queued_size_q <= '0;
      front_q <= '0;
      queue_fill_next_q <= '0;
      queue_fill_left_q <= '0;
      live_out_q <= '0;
      fill_out_q <= '0;
      owed_q <= '0;
      cancelled_q <= 1'b0;
      fill_open_q <= 1'b0;
      queue_fill_open_q <= 1'b0;
    end else begin
      leftover         = leftover_q;
      fill_next        = queue_fill_next_q;
      fill_left        = queue_fill_left_q;
      owed             = owed_q;
      taken_from_queue = 1'b0;

      // Count fill samples not yet taken
      if (pack_trk_gap && !pack_trk_queue) begin
        owed = owed + COUNT_W'(pack_trk_count);
      end
      owed = owed - COUNT_W'(fill_trk_take);

      // Advance the queued fill
      if (fill_done && (fill_left != '0)) begin
        fill_next = fill_next + 1'b1;
        fill_left = fill_left - 1'b1;
      end

      // Hand the head over, dropping leftovers first
      if (gapq_trk_take) begin
        if (leftover != '0) begin
          leftover = leftover - 1'b1;
        end else if (queued.size() != 0) begin
          entry = queued.pop_front();
          if (!flush) begin
            fill_next = entry.seq;
            fill_left = entry.count;
            owed = owed + COUNT_W'(entry.count);
            taken_from_queue = 1'b1;
          end
        end
      end

      // Queue the pushed gap
      if (pack_trk_gap && pack_trk_queue) begin
        entry.seq   = pack_trk_seq;
        entry.count = pack_trk_count;
        queued.push_back(entry);
      end

      if (flush) begin
        leftover = leftover + COUNT_W'(queued.size());
        queued.delete();
      end

      // Start the new epoch with nothing owed
      if (pack_trk_resync) begin
        fill_left = '0;
        owed = '0;
      end

      // Count fill samples in flight and note a cancel
      fill_out  = fill_out_q + COUNT_W'(fill_trk_take) - COUNT_W'(fill_done);
      cancelled = !pack_trk_resync && (cancelled_q || pack_trk_cancel);

      // End the open fill one cycle after it is no longer busy. A gap or a
      // fill take in that cycle keeps it open for one more cycle.
      fill_end = fill_open_q && !fill_busy && !pack_trk_gap && !fill_trk_take;

      // Note whether the open fill came from the queue
      if (taken_from_queue) begin
        queue_fill_open_q <= 1'b1;
      end else if (fill_end || (pack_trk_gap && !pack_trk_queue && !fill_open_q)) begin
        queue_fill_open_q <= 1'b0;
      end

      leftover_q <= leftover;
      queued_size_q <= COUNT_W'(queued.size());
      front_q <= (queued.size() != 0) ? queued[0] : '0;
      queue_fill_next_q <= fill_next;
      queue_fill_left_q <= fill_left;
      owed_q <= owed;
      live_out_q <= live_out_q + COUNT_W'(pack_trk_live) - COUNT_W'(cmp_trk_done && cmp_trk_live);
      fill_out_q <= fill_out;
      cancelled_q <= cancelled;
      fill_open_q <= (fill_out != '0) || ((owed != '0) && !cancelled) || (fill_open_q && !fill_end);
    end
  end

  // A spectrum arrives at the next sample of its beam, which the hold flag
  // was worked out for. The floor never lies above durable, so the spectrum
  // also lies no more than LEAD_MAX samples above durable.
  a_live_known :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    checked_q && pack_trk_live |-> pack_trk_seq == known_q);

  a_floor_durable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    checked_q && moved_guard_q && !pack_trk_resync |-> (trk_durable - wr_trk_floor) < HALF);

  a_live_lead :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    pack_trk_live |-> (pack_trk_seq - trk_durable) <= POS_W'(LEAD_MAX));

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) trk_hold);

  // Keep the room offered in the cycle the packer took the gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '0;
    end else begin
      room_q <= trk_gap_room;
    end
  end

  // A gap fits the room it was taken against, and reaches a beam whose pending
  // entries are all in use only to extend the newest
  a_gap_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    checked_q && pack_trk_gap && !pack_trk_queue |-> pack_trk_count <= room_q);

  a_gap_pending_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_trk_gap && !pack_trk_queue && pend_full |-> tail_q && !gap_pend);

  // A gap reaches the fill registers only while none of the beam waits in
  // the queue or is being filled from it, and a queued gap starts only on an
  // idle beam
  a_gap_behind_queue :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    pack_trk_gap && !pack_trk_queue |->
      !trk_queued && (queued_size_q == '0) && (queue_fill_left_q == '0));

  a_queue_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) queue_start |-> !trk_fill_active);

  // A take that meets an active fill is always a leftover, and one that is
  // not never meets a gap from the packer, so the fill range may load on it
  a_take_leftover :
  assert property (@(posedge clk) disable iff (!rst_n)
    gapq_trk_take && trk_fill_active |-> queue_skip_q != '0);

  a_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_take |-> !(pack_trk_gap && !pack_trk_queue));

  c_take_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) queue_take && queue_flush);

  // A resync finds no write outstanding and no queued gap of its own epoch,
  // and every fill sample of the epoch written unless a cancel came
  a_resync_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    pack_trk_resync |-> (live_out_q == '0) && (fill_out_q == '0) && (queued_size_q == '0) &&
      ((owed_q == '0) || cancelled_q));

  // The tracker counts the same queued gaps and leftovers
  a_queue_counts :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    checked_q |-> (COUNT_W'(queue_count_q) == queued_size_q) && (COUNT_W'(queue_skip_q) == leftover_q));

  // The flag of a non-empty queue follows the count
  a_queue_any :
  assert property (@(posedge clk) disable iff (!rst_n) queue_any_q == (queue_count_q != '0));

  // The queue hands over the beam's gaps in the order they were pushed
  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    gapq_trk_take && (leftover_q == '0) |->
      (queued_size_q != '0) && (gapq_trk_seq == front_q.seq) && (gapq_trk_count == front_q.count));

  // Work out the quiet, queued and leftover flags from the checker's own
  // counts. The tracker offers them from registers, so they trail by a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_expect_q  <= 1'b1;
      queued_expect_q <= 1'b0;
      skip_expect_q   <= 1'b0;
    end else if (ctrl_all_clear) begin
      quiet_expect_q  <= 1'b1;
      queued_expect_q <= 1'b0;
      skip_expect_q   <= 1'b0;
    end else begin
      quiet_expect_q  <= (live_out_q == '0) && !fill_open_q && (queued_size_q == '0);
      queued_expect_q <= (queued_size_q != '0) || queue_fill_open_q;
      skip_expect_q   <= leftover_q != '0;
    end
  end

  a_flags_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_quiet == quiet_expect_q) && (trk_queued == queued_expect_q) &&
      (trk_skip == skip_expect_q));

  // Durable stays at or below the oldest queued gap and the first incomplete
  // sample of a fill taken from the queue
  a_durable_cap :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    checked_q |-> ((queued_size_q == '0) || ((front_q.seq - trk_durable) < HALF)) &&
      ((queue_fill_left_q == '0) || ((queue_fill_next_q - trk_durable) < HALF)));

  c_queue_start :
  cover property (@(posedge clk) disable iff (!rst_n) queue_start);

  // A gap is held back only while every pending entry is in use or a resync
  // cancels the fill. The room comes from a register, so it opens one cycle
  // after an entry does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= !trk_fill_active || (!trk_fill_cancel && !pend_full);
    end
  end

  a_room_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> trk_gap_room == '1);

  // Take a gap while another is already pending, and use every entry
  c_gap_behind_pending :
  cover property (@(posedge clk) disable iff (!rst_n) gap_pend && pend_any);

  c_pending_full :
  cover property (@(posedge clk) disable iff (!rst_n) pend_full && pack_trk_gap);

  // Durable and valid_from never pass the written position
  a_durable_known :
  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> (known_q - trk_durable) < HALF);

  a_valid_from_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_q |-> (known_q - trk_valid_from) < HALF);

  // The packer never resynchronizes a ring while a write raises its valid_from
  a_resync_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_trk_resync && iss_trk_raise));

  // The issue stage raises valid_from only to a candidate above it
  assign cand_ahead = iss_trk_cand - trk_valid_from;

  a_raise_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_trk_raise |-> (cand_ahead != '0) && !cand_ahead[POS_W-1]);

  // The flag pulses once for every raise past the oldest sample a reader needs
  a_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> trk_overrun == expect_q);

endmodule
