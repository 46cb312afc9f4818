// Ring positions of one beam and pass

module mfrb_ring_track #(
  parameter int unsigned POS_W = 48,
  parameter int unsigned CNT_W = 8,
  parameter int unsigned FILL_W = 11,
  parameter int unsigned FILL_MAX = 1024,
  parameter int unsigned PEND_DEPTH = 2,
  parameter int unsigned QUEUE_W = 11,
  parameter int unsigned LEAD_MAX = 16317
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              ctrl_all_clear,
  input  logic              pack_trk_resync,
  input  logic              pack_trk_live,
  input  logic              pack_trk_gap,
  input  logic              pack_trk_queue,
  input  logic [ POS_W-1:0] pack_trk_seq,
  input  logic [ POS_W-1:0] pack_trk_next,
  input  logic [FILL_W-1:0] pack_trk_count,
  input  logic              pack_trk_cancel,
  input  logic              gapq_trk_take,
  input  logic [ POS_W-1:0] gapq_trk_seq,
  input  logic [ POS_W-1:0] gapq_trk_next,
  input  logic [FILL_W-1:0] gapq_trk_count,
  input  logic              fill_trk_take,
  input  logic              iss_trk_raise,
  input  logic [ POS_W-1:0] iss_trk_cand,
  input  logic              cmp_trk_done,
  input  logic              cmp_trk_live,
  input  logic [ POS_W-1:0] cmp_trk_next,
  input  logic              rd_trk_oldest_valid,
  input  logic [ POS_W-1:0] rd_trk_oldest,
  input  logic [ POS_W-1:0] wr_trk_floor,
  output logic              trk_started,
  output logic              trk_generation,
  output logic [       1:0] trk_restarts,
  output logic [ POS_W-1:0] trk_epoch,
  output logic [ POS_W-1:0] trk_durable,
  output logic [ POS_W-1:0] trk_valid_from,
  output logic              trk_fill_active,
  output logic              trk_fill_cancel,
  output logic [FILL_W-1:0] trk_fill_left,
  output logic [ POS_W-1:0] trk_fill_hi,
  output logic [FILL_W-1:0] trk_gap_room,
  output logic              trk_quiet,
  output logic              trk_queued,
  output logic              trk_skip,
  output logic              trk_hold,
  output logic              trk_fill_hold,
  output logic              trk_filling,
  output logic              trk_overrun
);

  logic                              started_q;
  logic [     POS_W-1:0]             epoch_q;
  logic                              generation_q;
  logic [     POS_W-1:0]             known_q;
  logic [     POS_W-1:0]             durable_q;
  logic [     POS_W-1:0]             valid_from_q;
  logic [     CNT_W-1:0]             live_out_q;
  logic [     CNT_W-1:0]             live_after_q;
  logic [     POS_W-1:0]             live_lo_q;
  logic                              fill_active_q;
  logic                              fill_cancel_q;
  logic [     POS_W-1:0]             fill_pos_q;
  logic [     POS_W-1:0]             fill_hi_q;
  logic [    FILL_W-1:0]             fill_left_q;
  logic [    FILL_W-1:0]             fill_out_q;
  logic                              tail_q;
  logic [PEND_DEPTH-1:0]             pend_valid_q;
  logic [PEND_DEPTH-1:0][ POS_W-1:0] pend_hi_q;
  logic [PEND_DEPTH-1:0][FILL_W-1:0] pend_count_q;
  logic [PEND_DEPTH-1:0][ CNT_W-1:0] pend_after_q;
  logic                              update_q;
  logic                              frozen_q;
  logic                              raised_q;
  logic                              overrun_q;
  logic [    FILL_W-1:0]             gap_room_q;
  logic [   QUEUE_W-1:0]             queue_count_q;
  logic [   QUEUE_W-1:0]             queue_skip_q;
  logic                              queue_any_q;
  logic                              queue_fill_q;
  logic [     POS_W-1:0]             queue_cap_q;
  logic                              quiet_q;
  logic                              queued_q;
  logic                              skip_q;
  logic                              hold_q;
  logic                              fill_hold_q;
  logic [           1:0]             restarts_q;

  logic                              live_done;
  logic                              fill_done;
  logic                              all_after;
  logic [     CNT_W-1:0]             live_remaining;
  logic                              live_jump;
  logic [PEND_DEPTH-1:0]             pend_all_after;
  logic [PEND_DEPTH-1:0][ CNT_W-1:0] pend_after_next;
  logic [PEND_DEPTH-1:0]             pend_newest;
  logic [PEND_DEPTH-1:0]             pend_free;
  logic                              pend_any;
  logic                              pend_full;
  logic [    FILL_W-1:0]             newest_count;
  logic                              pend_jump;
  logic [     POS_W-1:0]             pend_jump_hi;
  logic [      FILL_W:0]             extend_sum;
  logic [      FILL_W:0]             pend_sum;
  logic                              gap_new;
  logic                              gap_extend;
  logic                              gap_pend;
  logic                              gap_pend_extend;
  logic                              gap_track;
  logic                              gap_push;
  logic                              queue_flush;
  logic                              queue_take;
  logic                              queue_start;
  logic [   QUEUE_W-1:0]             queue_count_next;
  logic                              cap_on;
  logic [     POS_W-1:0]             cap;
  logic [     POS_W-1:0]             durable_free;
  logic                              fill_retire;
  logic                              promote;
  logic                              raise;
  logic [    FILL_W-1:0]             room_now;
  logic [     POS_W-1:0]             durable_next;
  logic                              any_event;
  logic                              quiet_now;
  logic [     POS_W-1:0]             lead;
  logic [     POS_W-1:0]             fill_lead;

  // Classify the completion
  assign live_done = cmp_trk_done && cmp_trk_live;
  assign fill_done = cmp_trk_done && !cmp_trk_live;

  // Every pending live sample lies above the gap being filled
  assign all_after = live_out_q == live_after_q;
  assign live_remaining = live_out_q - CNT_W'(live_done);

  // The oldest pending live sample skips over the gap being filled
  assign live_jump = fill_active_q && !all_after && (live_remaining == live_after_q);

  // Find the newest pending gap and the first free entry. Entry 0 is the
  // oldest, and the valid bits fill from it upward.
  assign pend_any = pend_valid_q[0];
  assign pend_full = pend_valid_q[PEND_DEPTH-1];

  for (genvar entry = 0; entry < PEND_DEPTH; entry++) begin : g_pend_find
    if (entry == PEND_DEPTH - 1) begin : g_last
      assign pend_newest[entry] = pend_valid_q[entry];
    end else begin : g_inner
      assign pend_newest[entry] = pend_valid_q[entry] && !pend_valid_q[entry+1];
    end
    if (entry == 0) begin : g_first
      assign pend_free[entry] = !pend_valid_q[entry];
    end else begin : g_later
      assign pend_free[entry] = pend_valid_q[entry-1] && !pend_valid_q[entry];
    end
  end

  always_comb begin
    newest_count = '0;
    for (int entry = 0; entry < PEND_DEPTH; entry++) begin
      if (pend_newest[entry]) begin
        newest_count = pend_count_q[entry];
      end
    end
  end

  // Skip pending gaps too when every live sample left lies above them. The
  // newest such gap wins, because gaps with no live sample between them are
  // passed together.
  always_comb begin
    pend_jump    = 1'b0;
    pend_jump_hi = '0;
    for (int entry = 0; entry < PEND_DEPTH; entry++) begin
      pend_all_after[entry] = live_out_q == pend_after_q[entry];
      pend_after_next[entry] = pend_after_q[entry] + CNT_W'(pack_trk_live) -
                               CNT_W'(live_done && pend_all_after[entry]);
      if (pend_valid_q[entry] && (live_remaining == pend_after_q[entry])) begin
        pend_jump    = 1'b1;
        pend_jump_hi = pend_hi_q[entry];
      end
    end
  end

  // Place an accepted gap. A gap that directly continues the newest gap of
  // the beam (the active fill or the newest pending gap) is added to it while
  // its size stays within FILL_MAX. Any other gap of a beam with an active
  // fill takes the next free pending entry. The packer holds a gap back only
  // when every entry is in use and the gap does not extend the newest.
  assign extend_sum = {1'b0, fill_left_q} + {1'b0, pack_trk_count};
  assign pend_sum = {1'b0, newest_count} + {1'b0, pack_trk_count};
  assign gap_track = pack_trk_gap && !pack_trk_queue;
  assign gap_new = gap_track && !fill_active_q;
  assign gap_extend = gap_track && fill_active_q && !pend_any && tail_q &&
                      (extend_sum <= (FILL_W + 1)'(FILL_MAX));
  assign gap_pend_extend = gap_track && fill_active_q && pend_any && tail_q &&
                           (pend_sum <= (FILL_W + 1)'(FILL_MAX));
  assign gap_pend = gap_track && fill_active_q && !gap_extend && !gap_pend_extend;

  // Count the gaps of the beam in the overflow queue. A resync, and the
  // cancel that comes before it, turn them into leftovers that are dropped as
  // they reach the head. A gap handed over in the same cycle is dropped too.
  assign gap_push = pack_trk_gap && pack_trk_queue;
  assign queue_flush = pack_trk_resync || (pack_trk_cancel && queue_any_q);
  assign queue_take = gapq_trk_take && (queue_skip_q == '0);
  assign queue_start = queue_take && !queue_flush;
  assign queue_count_next = queue_count_q + QUEUE_W'(gap_push) - QUEUE_W'(queue_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_skip_q  <= '0;
    end else if (ctrl_all_clear) begin
      queue_count_q <= '0;
      queue_skip_q  <= '0;
    end else if (queue_flush) begin
      queue_count_q <= '0;
      queue_skip_q  <= queue_skip_q + queue_count_q + QUEUE_W'(gap_push) - QUEUE_W'(gapq_trk_take);
    end else if (gap_push || gapq_trk_take) begin
      queue_count_q <= queue_count_next;
      queue_skip_q  <= queue_skip_q - QUEUE_W'(gapq_trk_take && !queue_take);
    end
  end

  // Keep a flop that flags a count above zero, because the filling flag
  // must leave at 15 % and an OR over the count does not fit there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_any_q <= 1'b0;
    end else if (ctrl_all_clear || queue_flush) begin
      queue_any_q <= 1'b0;
    end else if (gap_push || gapq_trk_take) begin
      queue_any_q <= queue_count_next != '0;
    end
  end

  // Note whether the active fill came from the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_fill_q <= 1'b0;
    end else if (ctrl_all_clear || gap_new || fill_retire) begin
      queue_fill_q <= 1'b0;
    end else if (queue_start) begin
      queue_fill_q <= 1'b1;
    end
  end

  // Hold durable below the oldest queued gap. The end of a finished queued
  // fill is a safe bound until the next one starts, because the queue keeps
  // the gaps of a beam in order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_cap_q <= '0;
    end else if (ctrl_all_clear) begin
      queue_cap_q <= '0;
    end else if (gap_push && (queue_count_q == '0) && !queue_fill_q) begin
      queue_cap_q <= pack_trk_seq;
    end else if (fill_retire && queue_fill_q) begin
      queue_cap_q <= fill_hi_q;
    end
  end

  assign cap_on = queue_any_q || queue_fill_q;
  assign cap = queue_fill_q ? fill_pos_q : queue_cap_q;

  // Retire a finished or cancelled fill, one cycle after a gap that may extend
  // it. A take arrives one cycle after the fill engine offered the sample, and
  // may meet a cancel, so it holds the fill open until the sample completes.
  assign fill_retire = fill_active_q && !pack_trk_gap && !fill_trk_take && (fill_out_q == '0) &&
                       ((fill_left_q == '0) || fill_cancel_q);

  // Start the oldest pending gap after a finished fill, or drop them all on a
  // cancel
  assign promote = fill_retire && pend_any && !fill_cancel_q;

  // Epoch and started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      epoch_q   <= '0;
    end else if (ctrl_all_clear) begin
      started_q <= 1'b0;
      epoch_q   <= '0;
    end else if (pack_trk_resync) begin
      started_q <= 1'b1;
      epoch_q   <= pack_trk_seq;
    end
  end

  // One past the newest sample handed to the writer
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

  // Count the live samples waiting for their completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_out_q <= '0;
    end else if (ctrl_all_clear) begin
      live_out_q <= '0;
    end else if (pack_trk_live || live_done) begin
      live_out_q <= live_remaining + CNT_W'(pack_trk_live);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_after_q <= '0;
    end else if (ctrl_all_clear || gap_new || queue_start) begin
      live_after_q <= '0;
    end else if (promote) begin
      live_after_q <= pend_after_next[0];
    end else if (fill_active_q && (pack_trk_live || (live_done && all_after))) begin
      live_after_q <= live_after_q + CNT_W'(pack_trk_live) - CNT_W'(live_done && all_after);
    end
  end

  // Count the pending live samples above each pending gap
  for (genvar entry = 0; entry < PEND_DEPTH; entry++) begin : g_pend_after
    logic [CNT_W-1:0] shift_after;

    if (entry == PEND_DEPTH - 1) begin : g_last
      assign shift_after = '0;
    end else begin : g_inner
      assign shift_after = pend_after_next[entry+1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_after_q[entry] <= '0;
      end else if (ctrl_all_clear || (gap_pend && pend_free[entry])) begin
        pend_after_q[entry] <= '0;
      end else if (promote) begin
        pend_after_q[entry] <= shift_after;
      end else if (pend_valid_q[entry] &&
                   (pack_trk_live || (live_done && pend_all_after[entry]))) begin
        pend_after_q[entry] <= pend_after_next[entry];
      end
    end
  end

  // Note whether the newest item was a gap, which a following gap continues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= 1'b0;
    end else if (ctrl_all_clear || pack_trk_resync || pack_trk_live) begin
      tail_q <= 1'b0;
    end else if (pack_trk_gap) begin
      tail_q <= 1'b1;
    end
  end

  // Track the oldest pending live sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_lo_q <= '0;
    end else if (ctrl_all_clear) begin
      live_lo_q <= '0;
    end else if (pack_trk_live && (live_remaining == '0)) begin
      live_lo_q <= pack_trk_seq;
    end else if (live_done && (live_remaining != '0)) begin
      if (pend_jump) begin
        live_lo_q <= pend_jump_hi;
      end else if (live_jump) begin
        live_lo_q <= fill_hi_q;
      end else begin
        live_lo_q <= cmp_trk_next;
      end
    end
  end

  // Fill range of the accepted gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_cancel_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      fill_active_q <= 1'b0;
      fill_cancel_q <= 1'b0;
    end else if (gap_new || queue_start) begin
      fill_active_q <= 1'b1;
      fill_cancel_q <= 1'b0;
    end else if (fill_retire) begin
      fill_active_q <= promote;
      fill_cancel_q <= 1'b0;
    end else if (pack_trk_cancel && fill_active_q) begin
      fill_cancel_q <= 1'b1;
    end
  end

  // Load the range on every take that is not a leftover, also on one that a
  // cancel drops in the same cycle, to keep the late cancel off the selects.
  // The fill then stays inactive, so the range is never used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_hi_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_hi_q <= '0;
    end else if (gap_new || gap_extend) begin
      fill_hi_q <= pack_trk_next;
    end else if (queue_take) begin
      fill_hi_q <= gapq_trk_next;
    end else if (promote) begin
      fill_hi_q <= pend_hi_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pos_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_pos_q <= '0;
    end else if (gap_new) begin
      fill_pos_q <= pack_trk_seq;
    end else if (queue_take) begin
      fill_pos_q <= gapq_trk_seq;
    end else if (promote) begin
      fill_pos_q <= pend_hi_q[0] - POS_W'(pend_count_q[0]);
    end else if (fill_done) begin
      fill_pos_q <= fill_pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_left_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_left_q <= '0;
    end else if (gap_new) begin
      fill_left_q <= pack_trk_count;
    end else if (queue_take) begin
      fill_left_q <= gapq_trk_count;
    end else if (gap_extend) begin
      fill_left_q <= extend_sum[FILL_W-1:0] - FILL_W'(fill_trk_take);
    end else if (promote) begin
      fill_left_q <= pend_count_q[0];
    end else if (fill_trk_take) begin
      fill_left_q <= fill_left_q - 1'b1;
    end
  end

  // Hold later gaps in order until the fills below them are done. A retire
  // moves every entry down by one, and a cancel drops them all.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      pend_valid_q <= '0;
    end else if (gap_pend) begin
      pend_valid_q <= pend_valid_q | pend_free;
    end else if (fill_retire) begin
      pend_valid_q <= fill_cancel_q ? '0 : pend_valid_q >> 1;
    end
  end

  for (genvar entry = 0; entry < PEND_DEPTH; entry++) begin : g_pend_range
    logic [ POS_W-1:0] shift_hi;
    logic [FILL_W-1:0] shift_count;

    if (entry == PEND_DEPTH - 1) begin : g_last
      assign shift_hi    = '0;
      assign shift_count = '0;
    end else begin : g_inner
      assign shift_hi    = pend_hi_q[entry+1];
      assign shift_count = pend_count_q[entry+1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_hi_q[entry]    <= '0;
        pend_count_q[entry] <= '0;
      end else if (ctrl_all_clear) begin
        pend_hi_q[entry]    <= '0;
        pend_count_q[entry] <= '0;
      end else if (gap_pend && pend_free[entry]) begin
        pend_hi_q[entry]    <= pack_trk_next;
        pend_count_q[entry] <= pack_trk_count;
      end else if (gap_pend_extend && pend_newest[entry]) begin
        pend_hi_q[entry]    <= pack_trk_next;
        pend_count_q[entry] <= pend_sum[FILL_W-1:0];
      end else if (promote) begin
        pend_hi_q[entry]    <= shift_hi;
        pend_count_q[entry] <= shift_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_out_q <= '0;
    end else if (fill_trk_take != fill_done) begin
      fill_out_q <= fill_trk_take ? fill_out_q + 1'b1 : fill_out_q - 1'b1;
    end
  end

  // A cancelled fill leaves its samples unwritten, so durable stays below them
  // until the resync that asked for the cancel starts the new epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else if (ctrl_all_clear || pack_trk_resync) begin
      frozen_q <= 1'b0;
    end else if ((fill_retire && fill_cancel_q) || queue_flush) begin
      frozen_q <= 1'b1;
    end
  end

  // Recompute durable after every change
  assign any_event = pack_trk_live || pack_trk_gap || cmp_trk_done || fill_retire || gapq_trk_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      update_q <= 1'b0;
    end else if (update_q || any_event) begin
      update_q <= any_event;
    end
  end

  always_comb begin
    if (fill_active_q && all_after) begin
      durable_free = fill_pos_q;
    end else if (live_out_q != '0) begin
      durable_free = live_lo_q;
    end else begin
      durable_free = known_q;
    end
  end

  // The live count above a queued fill starts at its hand-over and misses the
  // spectra taken while the gap waited, so the cap also covers that fill
  assign durable_next = (cap_on && ($signed(cap - durable_free) < 0)) ? cap : durable_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      durable_q <= '0;
    end else if (ctrl_all_clear) begin
      durable_q <= '0;
    end else if (pack_trk_resync) begin
      durable_q <= pack_trk_seq;
    end else if (update_q && !frozen_q) begin
      durable_q <= durable_next;
    end
  end

  // Raise valid_from as the first beat of a sample goes out. The issue stage
  // raises only for a candidate above valid_from, so no compare is made here.
  assign raise = iss_trk_raise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_from_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_from_q <= '0;
    end else if (pack_trk_resync) begin
      valid_from_q <= pack_trk_seq;
    end else if (raise) begin
      valid_from_q <= iss_trk_cand;
    end
  end

  // Flag an overwrite that a reader still needed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      raised_q <= 1'b0;
    end else if (raised_q || raise) begin
      raised_q <= raise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      overrun_q <= 1'b0;
    end else if (overrun_q || raised_q) begin
      overrun_q <= raised_q && rd_trk_oldest_valid && ($signed(valid_from_q - rd_trk_oldest) > 0);
    end
  end

  assign trk_started = started_q;
  assign trk_generation = generation_q;

  // Toggle the generation and count the starts modulo 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= 1'b0;
      restarts_q   <= '0;
    end else if (ctrl_all_clear) begin
      generation_q <= 1'b0;
      restarts_q   <= '0;
    end else if (pack_trk_resync) begin
      generation_q <= !generation_q;
      restarts_q   <= restarts_q + 1'b1;
    end
  end

  assign trk_restarts = restarts_q;
  assign trk_filling = fill_active_q || cap_on;
  assign trk_epoch = epoch_q;
  assign trk_durable = durable_q;
  assign trk_valid_from = valid_from_q;
  assign trk_fill_active = fill_active_q;
  assign trk_fill_cancel = fill_cancel_q;
  assign trk_fill_left = fill_left_q;
  assign trk_fill_hi = fill_hi_q;
  assign trk_overrun = overrun_q;

  assign quiet_now = (live_out_q == '0) && !fill_active_q && (queue_count_q == '0);

  // Offer the quiet, queued and leftover flags from registers, one cycle
  // behind the state. The packer holds a gap or resync for a cycle after its
  // previous item, and the queue hands a beam its next head at least two
  // cycles after the previous one, so neither acts on a flag that missed a
  // change.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q  <= 1'b1;
      queued_q <= 1'b0;
      skip_q   <= 1'b0;
    end else if (ctrl_all_clear) begin
      quiet_q  <= 1'b1;
      queued_q <= 1'b0;
      skip_q   <= 1'b0;
    end else begin
      quiet_q  <= quiet_now;
      queued_q <= cap_on;
      skip_q   <= queue_skip_q != '0;
    end
  end

  assign trk_quiet  = quiet_q;
  assign trk_queued = queued_q;
  assign trk_skip   = skip_q;

  // Hold the next spectrum while it lies more than LEAD_MAX samples above the
  // floor of its beam. The flag comes from a register, and the packer takes a
  // spectrum only once the trackers have seen its previous item, so known is
  // the spectrum's own sample. Within an epoch the floor falls only when
  // another pass starts a fill, and then only to that pass's newest sample,
  // so a flag one cycle old never lets a spectrum through too early.
  assign lead = known_q - wr_trk_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= lead > POS_W'(LEAD_MAX);
    end
  end

  assign trk_hold = hold_q;

  // Hold the fill on the same rule, from a register to keep the compare off
  // the fill engine's cycle. The engine acts on a flag one cycle old, when it
  // may have offered two samples that the flag has not counted, so the bound
  // is three lower. The engine offers the first sample of a new fill range no
  // sooner than three cycles after the range loads here, so the flag has
  // seen the range by then.
  assign fill_lead = fill_hi_q - POS_W'(fill_left_q) - wr_trk_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_hold_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      fill_hold_q <= 1'b0;
    end else begin
      fill_hold_q <= fill_lead > POS_W'(LEAD_MAX - 3);
    end
  end

  assign trk_fill_hold = fill_hold_q;

  // Find the samples that a new gap may bring without waiting
  always_comb begin
    if (!fill_active_q || (!fill_cancel_q && !pend_full)) begin
      room_now = '1;
    end else if (!fill_cancel_q && tail_q && (newest_count < FILL_W'(FILL_MAX))) begin
      room_now = FILL_W'(FILL_MAX) - newest_count;
    end else begin
      room_now = '0;
    end
  end

  // Offer the room from a register, one cycle behind the entries. Only the
  // packer's items lower the room, and the packer takes a gap only once the
  // register has seen every item it handed over, so the offered room never
  // exceeds the room that the gap finds when it arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_room_q <= '1;
    end else if (ctrl_all_clear) begin
      gap_room_q <= '1;
    end else begin
      gap_room_q <= room_now;
    end
  end

  assign trk_gap_room = gap_room_q;

endmodule
