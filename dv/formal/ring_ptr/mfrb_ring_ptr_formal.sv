// Ring pointer proof of one beam and pass

module mfrb_ring_ptr_formal #(
    parameter int unsigned POS_W = 5,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned CNT_W = 3,
    parameter int unsigned FILL_W = 3,
    parameter int unsigned GAP_LIMIT = 3,
    parameter int unsigned AHEAD_LIMIT = DEPTH - 2,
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
    input logic [ POS_W-1:0] reader_oldest
);

  localparam int unsigned SLOTS = 1 << POS_W;
  localparam int unsigned HALF = SLOTS / 2;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH + 1);

  // Tracker outputs
  logic                               started;
  logic [       POS_W-1:0]            epoch;
  logic [       POS_W-1:0]            durable;
  logic [       POS_W-1:0]            valid_from;
  logic                               fill_active;
  logic                               fill_cancel;
  logic [      FILL_W-1:0]            fill_left;
  logic [       POS_W-1:0]            fill_hi;
  logic                               quiet;
  logic                               overrun;

  // Environment state
  logic                               past_valid_q;
  logic [       POS_W-1:0]            known_q;
  logic [       POS_W-1:0]            live_next_q;
  logic [       CNT_W-1:0]            live_waiting_q;
  logic [FLIGHT_DEPTH-1:0]            flight_live_q;
  logic [FLIGHT_DEPTH-1:0][POS_W-1:0] flight_seq_q;
  logic [    FLIGHT_W-1:0]            flight_count_q;
  logic                               issued_q;
  logic [       POS_W-1:0]            issued_seq_q;
  logic                               resync_q;
  logic [       POS_W-1:0]            durable_q;
  logic [       POS_W-1:0]            valid_from_q;

  // Events offered to the tracker
  logic                               do_resync;
  logic                               do_live;
  logic                               do_gap;
  logic                               do_issue_live;
  logic                               do_fill;
  logic                               do_issue;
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

  // Legal events, as the packer, fill engine and issue stage offer them
  assign flight_room = 32'(flight_count_q) < FLIGHT_DEPTH;
  assign fill_seq = fill_hi - POS_W'(fill_left);

  assign do_resync = rst_n && want_resync && quiet && (live_waiting_q == '0) &&
                     (flight_count_q == '0);
  assign do_gap = rst_n && !do_resync && want_gap && started && !fill_active &&
                  (live_waiting_q == '0) && (gap_count != '0) && (32'(gap_count) <= GAP_LIMIT) &&
                  (32'(POS_W'(known_q + POS_W'(gap_count) - durable)) <= AHEAD_LIMIT);
  assign do_live = rst_n && !do_resync && !do_gap && want_live && started &&
                   (32'(live_waiting_q) < LIVE_LIMIT) &&
                   (32'(POS_W'(known_q + 1'b1 - durable)) <= AHEAD_LIMIT);
  assign do_issue_live = rst_n && want_issue_live && (live_waiting_q != '0) && flight_room;
  assign do_fill = rst_n && !do_issue_live && want_fill && fill_active && !fill_cancel &&
                   (fill_left != '0) && flight_room;
  assign do_issue = do_issue_live || do_fill;
  assign do_done = rst_n && want_done && (flight_count_q != '0);

  assign event_next = do_gap ? known_q + POS_W'(gap_count) : known_q + 1'b1;
  assign issue_seq = do_issue_live ? live_next_q : fill_seq;
  assign issue_cand = issue_seq + 1'b1 - POS_W'(DEPTH);
  assign done_live = flight_live_q[0];
  assign done_next = flight_seq_q[0] + 1'b1;

  mfrb_ring_track #(
      .POS_W (POS_W),
      .CNT_W (CNT_W),
      .FILL_W(FILL_W)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_clear     (1'b0),
      .pack_trk_resync    (do_resync),
      .pack_trk_live      (do_live),
      .pack_trk_gap       (do_gap),
      .pack_trk_seq       (do_resync ? new_epoch : known_q),
      .pack_trk_next      (event_next),
      .pack_trk_count     (gap_count),
      .pack_trk_cancel    (want_cancel && want_resync),
      .fill_trk_take      (do_fill),
      .iss_trk_first      (do_issue),
      .iss_trk_cand       (issue_cand),
      .cmp_trk_done       (do_done),
      .cmp_trk_live       (done_live),
      .cmp_trk_next       (done_next),
      .rd_trk_oldest_valid(reader_valid),
      .rd_trk_oldest      (reader_oldest),
      .trk_started        (started),
      .trk_epoch          (epoch),
      .trk_durable        (durable),
      .trk_valid_from     (valid_from),
      .trk_fill_active    (fill_active),
      .trk_fill_cancel    (fill_cancel),
      .trk_fill_left      (fill_left),
      .trk_fill_hi        (fill_hi),
      .trk_quiet          (quiet),
      .trk_overrun        (overrun)
  );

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
      flight_seq_q   <= '0;
    end else begin
      logic [FLIGHT_DEPTH-1:0] live_next;
      logic [FLIGHT_DEPTH-1:0][POS_W-1:0] seq_next;
      logic [FLIGHT_W-1:0] count_next;

      live_next  = flight_live_q;
      seq_next   = flight_seq_q;
      count_next = flight_count_q;
      if (do_done) begin
        live_next  = live_next >> 1;
        seq_next   = seq_next >> POS_W;
        count_next = count_next - 1'b1;
      end
      if (do_issue) begin
        live_next[count_next] = do_issue_live;
        seq_next[count_next] = issue_seq;
        count_next = count_next + 1'b1;
      end
      flight_live_q  <= live_next;
      flight_seq_q   <= seq_next;
      flight_count_q <= count_next;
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
    end else begin
      issued_q <= do_issue;
      issued_seq_q <= issue_seq;
      resync_q <= do_resync;
      durable_q <= durable;
      valid_from_q <= valid_from;
    end
  end

  // Properties
  function automatic logic ahead_or_equal(logic [POS_W-1:0] later, logic [POS_W-1:0] earlier);
    return 32'(POS_W'(later - earlier)) < HALF;
  endfunction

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
