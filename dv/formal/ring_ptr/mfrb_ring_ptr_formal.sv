// Ring pointer proof of one beam and pass

module mfrb_ring_ptr_formal #(
  parameter int unsigned POS_W = 5,
  parameter int unsigned DEPTH = 8,
  parameter int unsigned CNT_W = 3,
  parameter int unsigned FILL_W = 3,
  parameter int unsigned GAP_LIMIT = 3,
  parameter int unsigned LEAD_MAX = DEPTH - 3,
  parameter int unsigned LIVE_LIMIT = 3,
  parameter int unsigned FLIGHT_DEPTH = 4
) (
  input logic              clk,
  input logic              rst_n,
  input logic              want_resync,
  input logic [ POS_W-1:0] new_epoch,
  input logic              want_live,
  input logic              want_gap,
  input logic [FILL_W-1:0] gap_count,
  input logic              want_cancel,
  input logic              want_issue_live,
  input logic              want_fill,
  input logic              want_done,
  input logic              reader_valid,
  input logic [ POS_W-1:0] reader_oldest,
  input logic [ POS_W-1:0] writer_floor
);

  localparam int unsigned SLOTS = 1 << POS_W;
  localparam int unsigned HALF = SLOTS / 2;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH + 1);

  function automatic logic ahead_or_equal(logic [POS_W-1:0] later, logic [POS_W-1:0] earlier);
    return 32'(POS_W'(later - earlier)) < HALF;
  endfunction

  function automatic logic in_range(logic [POS_W-1:0] value, logic [POS_W-1:0] low,
                                    logic [POS_W-1:0] high);
    return POS_W'(value - low) <= POS_W'(high - low);
  endfunction

  function automatic logic in_span(logic [POS_W-1:0] value, logic [POS_W-1:0] low,
                                   logic [POS_W-1:0] high);
    return POS_W'(value - low) < POS_W'(high - low);
  endfunction

  // Tracker outputs
  logic                               started;
  logic [       POS_W-1:0]            epoch;
  logic [       POS_W-1:0]            durable;
  logic [       POS_W-1:0]            valid_from;
  logic                               fill_active;
  logic                               fill_cancel;
  logic [      FILL_W-1:0]            fill_left;
  logic [       POS_W-1:0]            fill_hi;
  logic [      FILL_W-1:0]            gap_room;
  logic                               quiet;
  logic                               hold;
  logic                               fill_hold;
  logic                               overrun;

  // Environment state
  logic                               past_valid_q;
  logic [       POS_W-1:0]            known_q;
  logic [       POS_W-1:0]            live_next_q;
  logic [       CNT_W-1:0]            live_waiting_q;
  logic [FLIGHT_DEPTH-1:0]            flight_live_q;
  logic [FLIGHT_DEPTH-1:0][POS_W-1:0] flight_seq_q;
  logic [    FLIGHT_W-1:0]            flight_count_q;
  logic [FLIGHT_DEPTH-1:0]            flight_after_q;
  logic [       POS_W-1:0]            issued_top_q;
  logic                               issued_q;
  logic [       POS_W-1:0]            issued_seq_q;
  logic                               resync_q;
  logic [       POS_W-1:0]            durable_q;
  logic [       POS_W-1:0]            valid_from_q;
  logic [             1:0][POS_W-1:0] floor_history_q;
  logic                               live_hold_q;
  logic                               fill_offer_q;
  logic                               fill_settled_q;
  logic                               resync_wait_q;

  // Events offered to the tracker
  logic                               do_resync;
  logic                               do_live;
  logic                               do_gap;
  logic                               gap_fits;
  logic                               gap_tail_q;
  logic                               settle_q;
  logic                               settle_second_q;
  logic                               do_cancel;
  logic                               items_blocked;
  logic                               do_issue_live;
  logic                               do_fill;
  logic                               do_issue;
  logic                               do_raise;
  logic                               do_done;
  logic [       POS_W-1:0]            event_next;
  logic [       POS_W-1:0]            issue_seq;
  logic [       POS_W-1:0]            issue_cand;
  logic [       POS_W-1:0]            done_next;
  logic                               done_live;
  logic [       POS_W-1:0]            fill_seq;
  logic                               flight_room;

  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
  end

  // Start in reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_n);
    end
  end

  // Keep the floor at or below durable, as the lowest durable position of the
  // beam includes this pass. It is left free in the cycle of a resync and the
  // cycle after, while the floor register still holds the old epoch.
  always_comb begin
    if (rst_n && past_valid_q && !resync_q && !do_resync) begin
      assume (32'(POS_W'(durable - writer_floor)) < HALF);
    end
  end

  // Legal events, as the packer, fill engine and issue stage offer them
  assign flight_room = 32'(flight_count_q) < FLIGHT_DEPTH;
  assign fill_seq = fill_hi - POS_W'(fill_left);

  // A cancel comes only while a resync waits at the packer's output, and it
  // holds every later item of the pass behind it
  assign do_cancel = want_cancel && want_resync;
  assign items_blocked = do_cancel || resync_wait_q;

  assign do_resync = rst_n && want_resync && quiet && !settle_q && (live_waiting_q == '0) &&
                     (flight_count_q == '0);
  assign gap_fits = !fill_active || (gap_tail_q && !fill_cancel &&
                                      (32'(fill_left) + 32'(gap_count) <= GAP_LIMIT));
  assign do_gap = rst_n && !do_resync && !items_blocked && want_gap && started && gap_fits &&
                  (live_waiting_q == '0) && (gap_count != '0) && (32'(gap_count) <= GAP_LIMIT);

  // Take a spectrum as the packer does, two cycles after the previous item
  // and only while the hold flag that the packer saw a cycle earlier is clear
  assign do_live = rst_n && !do_resync && !do_gap && !items_blocked && want_live && started &&
                   !settle_q && !settle_second_q && !live_hold_q &&
                   (32'(live_waiting_q) < LIVE_LIMIT);
  assign do_issue_live = rst_n && want_issue_live && (live_waiting_q != '0) && flight_room;

  // Take a fill sample one cycle after the fill engine offered it under a
  // clear fill hold. The engine picks and loads a new fill range before it
  // offers from it, so an offer waits until the range has been active for
  // two cycles.
  assign do_fill = rst_n && !do_issue_live && want_fill && fill_active && !fill_cancel &&
                   fill_offer_q && (fill_left != '0) && flight_room;
  assign do_issue = do_issue_live || do_fill;
  assign do_done = rst_n && want_done && (flight_count_q != '0);

  assign event_next = do_gap ? known_q + POS_W'(gap_count) : known_q + 1'b1;
  assign issue_seq = do_issue_live ? live_next_q : fill_seq;
  assign issue_cand = issue_seq + 1'b1 - POS_W'(DEPTH);

  // Raise valid_from only for a candidate above it, as the issue stage does
  assign do_raise = do_issue && (POS_W'(issue_cand - valid_from) != '0) &&
                    (32'(POS_W'(issue_cand - valid_from)) < HALF);
  assign done_live = flight_live_q[0];
  assign done_next = flight_seq_q[0] + 1'b1;

  mfrb_ring_track #(
    .POS_W   (POS_W),
    .CNT_W   (CNT_W),
    .FILL_W  (FILL_W),
    .FILL_MAX(GAP_LIMIT),
    .LEAD_MAX(LEAD_MAX)
  ) u_track (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (1'b0),
    .pack_trk_resync    (do_resync),
    .pack_trk_live      (do_live),
    .pack_trk_gap       (do_gap),
    .pack_trk_queue     (1'b0),
    .pack_trk_seq       (do_resync ? new_epoch : known_q),
    .pack_trk_next      (event_next),
    .pack_trk_count     (gap_count),
    .pack_trk_cancel    (do_cancel),
    .gapq_trk_take      (1'b0),
    .gapq_trk_seq       ('0),
    .gapq_trk_next      ('0),
    .gapq_trk_count     ('0),
    .fill_trk_take      (do_fill),
    .iss_trk_raise      (do_raise),
    .iss_trk_cand       (issue_cand),
    .cmp_trk_done       (do_done),
    .cmp_trk_live       (done_live),
    .cmp_trk_next       (done_next),
    .rd_trk_oldest_valid(reader_valid),
    .rd_trk_oldest      (reader_oldest),
    .wr_trk_floor       (writer_floor),
    .trk_started        (started),
    .trk_epoch          (epoch),
    .trk_durable        (durable),
    .trk_valid_from     (valid_from),
    .trk_fill_active    (fill_active),
    .trk_fill_cancel    (fill_cancel),
    .trk_fill_left      (fill_left),
    .trk_fill_hi        (fill_hi),
    .trk_gap_room       (gap_room),
    .trk_quiet          (quiet),
    .trk_queued         (),
    .trk_skip           (),
    .trk_hold           (hold),
    .trk_fill_hold      (fill_hold),
    .trk_overrun        (overrun)
  );

  // Note whether the newest item was a gap, which a following gap extends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_tail_q <= 1'b0;
    end else if (do_resync || do_live) begin
      gap_tail_q <= 1'b0;
    end else if (do_gap) begin
      gap_tail_q <= 1'b1;
    end
  end

  // Hold a resync for a cycle after each item, as the packer does, because the
  // quiet flag sees the item a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
      settle_second_q <= 1'b0;
    end else begin
      settle_q <= do_resync || do_live || do_gap;
      settle_second_q <= settle_q;
    end
  end

  // Note the flags as the packer and fill engine see them, and a resync
  // that waits behind its cancel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_hold_q <= 1'b0;
      fill_offer_q <= 1'b0;
      fill_settled_q <= 1'b0;
      resync_wait_q <= 1'b0;
    end else begin
      live_hold_q <= hold;
      fill_offer_q <= fill_active && fill_settled_q && !fill_cancel && !fill_hold;
      fill_settled_q <= fill_active;
      resync_wait_q <= !do_resync && items_blocked;
    end
  end

  // Follow the accepted and the written samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
      live_next_q <= '0;
      live_waiting_q <= '0;
    end else begin
      if (do_resync) begin
        known_q <= new_epoch;
        live_next_q <= new_epoch;
      end else if (do_live || do_gap) begin
        known_q <= event_next;
      end
      if (do_gap) begin
        live_next_q <= event_next;
      end else if (do_issue_live) begin
        live_next_q <= live_next_q + 1'b1;
      end
      live_waiting_q <= live_waiting_q + CNT_W'(do_live) - CNT_W'(do_issue_live);
    end
  end

  // Samples written and waiting for completion, in write order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_count_q <= '0;
      flight_live_q  <= '0;
      flight_after_q <= '0;
      flight_seq_q   <= '0;
    end else begin
      logic [FLIGHT_DEPTH-1:0] live_next;
      logic [FLIGHT_DEPTH-1:0] after_next;
      logic [FLIGHT_DEPTH-1:0][POS_W-1:0] seq_next;
      logic [FLIGHT_W-1:0] count_next;

      live_next  = flight_live_q;
      after_next = flight_after_q;
      seq_next   = flight_seq_q;
      count_next = flight_count_q;
      if (do_done) begin
        live_next  = live_next >> 1;
        after_next = after_next >> 1;
        seq_next   = seq_next >> POS_W;
        count_next = count_next - 1'b1;
      end
      if (do_gap) begin
        after_next = '0;
      end
      if (do_issue) begin
        live_next[count_next] = do_issue_live;
        after_next[count_next] = do_issue_live;
        seq_next[count_next] = issue_seq;
        count_next = count_next + 1'b1;
      end
      flight_live_q  <= live_next;
      flight_after_q <= after_next;
      flight_seq_q   <= seq_next;
      flight_count_q <= count_next;
    end
  end

  // One past the highest sample written in the epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_top_q <= '0;
    end else if (do_resync) begin
      issued_top_q <= new_epoch;
    end else if (do_issue && ahead_or_equal(issue_seq, issued_top_q)) begin
      issued_top_q <= issue_seq + 1'b1;
    end
  end

  // Remember the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      issued_seq_q <= '0;
      resync_q <= 1'b1;
      durable_q <= '0;
      valid_from_q <= '0;
      floor_history_q <= '0;
    end else begin
      issued_q <= do_issue;
      issued_seq_q <= issue_seq;
      resync_q <= do_resync;
      durable_q <= durable;
      valid_from_q <= valid_from;
      floor_history_q <= {floor_history_q[0], writer_floor};
    end
  end

  // Properties

  // Samples not yet complete: live ones still to write, fill ones still to
  // write (also when cancelled, since they stay unwritten), and those in flight
  logic durable_below_incomplete;

  always_comb begin
    durable_below_incomplete = 1'b1;
    if ((live_waiting_q != '0) && !ahead_or_equal(live_next_q, durable)) begin
      durable_below_incomplete = 1'b0;
    end
    if (fill_active && (fill_left != '0) && !ahead_or_equal(fill_seq, durable)) begin
      durable_below_incomplete = 1'b0;
    end
    for (int entry = 0; entry < FLIGHT_DEPTH; entry++) begin
      if ((entry < int'(flight_count_q)) && !ahead_or_equal(flight_seq_q[entry], durable)) begin
        durable_below_incomplete = 1'b0;
      end
    end
  end

  // Strengthening invariants. They tie the tracker's counters and positions to
  // the samples that the harness holds, so that the proof closes by induction.
  logic [FLIGHT_W-1:0] live_in_flight;
  logic [FLIGHT_W-1:0] fill_in_flight;
  logic [FLIGHT_W-1:0] after_in_flight;
  logic [FLIGHT_W-1:0] before_in_flight;
  logic [   POS_W-1:0] oldest_live;
  logic                flight_order;
  logic                flight_window;

  always_comb begin
    logic [FLIGHT_W-1:0] fills;
    logic [FLIGHT_W-1:0] afters;
    logic [FLIGHT_W-1:0] befores;
    logic [FLIGHT_W-1:0] lives;
    logic                other_seen;

    live_in_flight   = '0;
    fill_in_flight   = '0;
    after_in_flight  = '0;
    before_in_flight = '0;
    for (int entry = 0; entry < FLIGHT_DEPTH; entry++) begin
      if (entry < int'(flight_count_q)) begin
        if (flight_live_q[entry]) begin
          live_in_flight = live_in_flight + 1'b1;
          if (flight_after_q[entry]) begin
            after_in_flight = after_in_flight + 1'b1;
          end else begin
            before_in_flight = before_in_flight + 1'b1;
          end
        end else begin
          fill_in_flight = fill_in_flight + 1'b1;
        end
      end
    end

    oldest_live = live_next_q;
    for (int entry = FLIGHT_DEPTH - 1; entry >= 0; entry--) begin
      if ((entry < int'(flight_count_q)) && flight_live_q[entry]) begin
        oldest_live = flight_seq_q[entry];
      end
    end

    flight_order = 1'b1;
    flight_window = 1'b1;
    fills = '0;
    afters = '0;
    befores = '0;
    lives = '0;
    other_seen = 1'b0;
    for (int entry = 0; entry < FLIGHT_DEPTH; entry++) begin
      if (entry < int'(flight_count_q)) begin
        if (!in_span(
                flight_seq_q[entry], durable, known_q
            ) || (32'(POS_W'(flight_seq_q[entry] - valid_from)) >= DEPTH) || !in_span(
                flight_seq_q[entry], valid_from, issued_top_q
            )) begin
          flight_window = 1'b0;
        end
        if (!flight_live_q[entry]) begin
          if (flight_seq_q[entry] != POS_W'(u_track.fill_pos_q + POS_W'(fills))) begin
            flight_order = 1'b0;
          end
          fills = fills + 1'b1;
          other_seen = 1'b1;
        end else if (fill_active && flight_after_q[entry]) begin
          if (!u_track.frozen_q &&
              (flight_seq_q[entry] != POS_W'(live_next_q - POS_W'(after_in_flight) + POS_W'(afters)))) begin
            flight_order = 1'b0;
          end
          afters = afters + 1'b1;
          other_seen = 1'b1;
        end else if (fill_active) begin
          if (other_seen || (!u_track.frozen_q && (flight_seq_q[entry] !=
              POS_W'(u_track.fill_pos_q - POS_W'(before_in_flight) + POS_W'(befores))))) begin
            flight_order = 1'b0;
          end
          befores = befores + 1'b1;
        end else if (!u_track.frozen_q) begin
          if (flight_seq_q[entry] != POS_W'(live_next_q - POS_W'(live_in_flight) + POS_W'(lives))) begin
            flight_order = 1'b0;
          end
        end
        if (flight_live_q[entry]) begin
          lives = lives + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && past_valid_q) begin
      // Counts within the harness limits
      a_inv_flight_limit : assert (32'(flight_count_q) <= FLIGHT_DEPTH);
      a_inv_live_limit : assert (32'(live_waiting_q) <= LIVE_LIMIT);
      a_inv_fill_limit : assert (32'(fill_left) <= GAP_LIMIT);

      // Tracker counters against the harness
      a_inv_known : assert (u_track.known_q == known_q);
      a_inv_live_sum : assert (POS_W'(live_next_q + POS_W'(live_waiting_q)) == known_q);
      a_inv_live_out : assert (u_track.live_out_q == CNT_W'(live_waiting_q + live_in_flight));
      a_inv_fill_out : assert (u_track.fill_out_q == FILL_W'(fill_in_flight));
      a_inv_fill_idle : assert (fill_active || (fill_in_flight == '0));

      // A gap arrives only while no fill is active or to extend the active
      // fill, so none is ever pending
      a_inv_no_pending : assert (!u_track.pend_valid_q);

      // No gap goes to the overflow queue here
      a_inv_no_queue :
      assert ((u_track.queue_count_q == '0) && (u_track.queue_skip_q == '0) &&
              !u_track.queue_any_q && !u_track.queue_fill_q);
      a_inv_tail : assert (u_track.tail_q == gap_tail_q);
      a_inv_tail_quiet : assert (!gap_tail_q || (live_waiting_q == '0));
      a_inv_tail_after :
      assert (!gap_tail_q || !fill_active || ((u_track.live_after_q == '0) && (fill_hi == known_q)));
      a_inv_started : assert (started || (known_q == '0));
      a_inv_quiet : assert (!quiet || settle_q || ((u_track.live_out_q == '0) && !fill_active));
      a_inv_idle_start :
      assert (started || ((live_waiting_q == '0) && (flight_count_q == '0) && !fill_active));

      // The checked properties as state invariants
      a_inv_complete : assert (durable_below_incomplete);
      a_inv_durable_known : assert (ahead_or_equal(known_q, durable));
      a_inv_valid_from_known : assert (ahead_or_equal(known_q, valid_from));
      a_inv_slot : assert (!issued_q || (32'(POS_W'(issued_seq_q - valid_from)) < DEPTH));
      a_inv_durable_forward : assert (resync_q || ahead_or_equal(durable, durable_q));
      a_inv_valid_from_forward : assert (resync_q || ahead_or_equal(valid_from, valid_from_q));

      // Samples in flight
      a_inv_flight_order : assert (flight_order);
      a_inv_flight_window : assert (flight_window);

      // Positions. Only a gap brings samples past the hold, and only up to
      // GAP_LIMIT while it has samples left to fill.
      a_inv_ahead : assert (32'(POS_W'(known_q - durable)) <= LEAD_MAX + 1 + GAP_LIMIT);
      a_inv_ahead_live :
      assert ((gap_tail_q && (fill_active || u_track.frozen_q)) ||
              (32'(POS_W'(known_q - durable)) <= LEAD_MAX + 1));
      a_inv_top_ahead :
      assert (u_track.frozen_q || (32'(POS_W'(issued_top_q - durable)) <= LEAD_MAX + 1));
      a_inv_resync : assert (!resync_q || (known_q == durable));
      a_inv_cancel_active : assert (!fill_cancel || fill_active);
      a_inv_cancel_wait : assert (!(fill_cancel || u_track.frozen_q) || resync_wait_q);
      a_inv_top : assert (in_range(issued_top_q, valid_from, known_q));
      a_inv_top_durable : assert (u_track.frozen_q || in_range(issued_top_q, durable, known_q));
      a_inv_valid_from_top :
      assert (in_range(valid_from, POS_W'(issued_top_q - POS_W'(DEPTH)), issued_top_q));
      a_inv_valid_from_durable : assert (32'(POS_W'(durable - valid_from)) <= DEPTH);
      a_inv_top_live :
      assert (u_track.frozen_q || (fill_active && (live_next_q == fill_hi)) || in_range(
          issued_top_q, live_next_q, known_q
      ));
      a_inv_top_waiting :
      assert ((live_waiting_q == '0) || in_range(issued_top_q, valid_from, live_next_q));

      // Gap being filled
      if (fill_active) begin
        a_inv_fill_sum :
        assert (POS_W'(u_track.fill_pos_q + POS_W'(u_track.fill_out_q) + POS_W'(fill_left)) ==
                fill_hi);
        a_inv_fill_next : assert (u_track.frozen_q || in_range(fill_seq, durable, issued_top_q));
        a_inv_fill_seq : assert (in_range(fill_seq, u_track.fill_pos_q, known_q));
        a_inv_fill_hi : assert (in_range(fill_hi, u_track.fill_pos_q, known_q));
        a_inv_fill_ahead : assert (32'(POS_W'(fill_seq - durable)) <= LEAD_MAX + 1);
        a_inv_fill_pos : assert (in_range(u_track.fill_pos_q, durable, known_q));
        a_inv_after_start : assert (in_range(live_next_q, fill_hi, known_q));
        a_inv_after_above : assert (32'(after_in_flight) <= 32'(POS_W'(live_next_q - fill_hi)));
        a_inv_after_kept :
        assert ((before_in_flight == '0) ||
                (POS_W'(live_next_q - fill_hi) == POS_W'(after_in_flight)));
        a_inv_after : assert (u_track.live_after_q == CNT_W'(live_waiting_q + after_in_flight));
      end

      // Top after the gap and oldest live sample
      if (!fill_active && !u_track.frozen_q && (live_waiting_q == '0)) begin
        a_inv_top_idle : assert (issued_top_q == known_q);
      end
      if (!u_track.frozen_q && (u_track.live_out_q != '0)) begin
        a_inv_live_lo : assert (u_track.live_lo_q == oldest_live);
      end
      if (!u_track.frozen_q && !(fill_active && (u_track.live_out_q == u_track.live_after_q)) &&
          (u_track.live_out_q != '0)) begin
        a_inv_live_lo_top : assert (in_range(u_track.live_lo_q, durable, issued_top_q));
      end
    end
  end

  // Check the lead rule against the floor that each hold was worked out from.
  // Both holds trail the floor by two cycles. A floor that falls meanwhile, as when another pass of the beam
  // starts a fill, may leave a sample up to that fall above LEAD_MAX.
  logic floor_steady;

  assign floor_steady = ahead_or_equal(floor_history_q[0], floor_history_q[1]) &&
                        ahead_or_equal(writer_floor, floor_history_q[0]);

  always_comb begin
    if (rst_n && past_valid_q) begin
      if (do_live) begin
        a_live_lead : assert (32'(POS_W'(known_q - floor_history_q[1])) <= LEAD_MAX);
      end
      if (do_live && floor_steady) begin
        a_live_lead_now : assert (32'(POS_W'(known_q - writer_floor)) <= LEAD_MAX);
      end
      if (do_fill) begin
        a_fill_lead : assert (32'(POS_W'(fill_seq - floor_history_q[1])) <= LEAD_MAX);
      end
      if (do_fill && floor_steady) begin
        a_fill_lead_now : assert (32'(POS_W'(fill_seq - writer_floor)) <= LEAD_MAX);
      end
    end
  end

  // Reach a filled gap with live samples behind it, a raised valid_from, a
  // fill extended while its writes are in flight, and spectra and fills
  // taken at the largest lead over a floor below durable
  always_comb begin
    if (rst_n) begin
      c_fill_done : cover (u_track.fill_retire && !fill_cancel && (u_track.live_after_q != '0));
      c_valid_from_raised : cover (u_track.raise && (32'(POS_W'(valid_from - epoch)) >= DEPTH / 2));
      c_fill_extended : cover (u_track.gap_extend && (u_track.fill_out_q != '0));
      c_live_edge :
      cover (do_live && (32'(POS_W'(known_q - floor_history_q[1])) == LEAD_MAX) &&
             (known_q != epoch) && (floor_history_q[1] != durable));
      c_fill_edge :
      cover (do_fill && (32'(POS_W'(fill_seq - floor_history_q[1])) == LEAD_MAX - 1) &&
             (floor_history_q[1] != durable));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      // The slot being written holds a sample below valid_from
      if (issued_q) begin
        a_slot_guarded : assert (32'(POS_W'(issued_seq_q - valid_from)) < DEPTH);
      end

      // Durable stays below every sample not yet complete
      a_durable_complete : assert (durable_below_incomplete);

      // Durable and valid_from never exceed the written position
      a_durable_known : assert (ahead_or_equal(known_q, durable));
      a_valid_from_known : assert (ahead_or_equal(known_q, valid_from));

      // Neither moves back within an epoch
      if (!resync_q) begin
        a_durable_forward : assert (ahead_or_equal(durable, durable_q));
        a_valid_from_forward : assert (ahead_or_equal(valid_from, valid_from_q));
      end
    end
  end

endmodule
