// Background zero fill of ring gaps

module mfrb_ring_fill
  import mfrb_pkg::*;
#(
  parameter  int unsigned NUM_ENTRIES = NUM_PASSES * NUM_BEAMS,
  localparam int unsigned ENTRY_W     = PASS_W + BEAM_W
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               ctrl_all_clear,
  input  logic                               ctrl_all_halt,
  input  logic [NUM_ENTRIES-1:0]             trk_fill_active,
  input  logic [NUM_ENTRIES-1:0]             trk_fill_cancel,
  input  logic [NUM_ENTRIES-1:0][ GAP_W-1:0] trk_fill_left,
  input  logic [NUM_ENTRIES-1:0][ SEQ_W-1:0] trk_fill_hi,
  input  logic [NUM_ENTRIES-1:0]             trk_fill_hold,
  input  logic [ NUM_PASSES-1:0]             gapq_fill_urgent,
  input  logic [ NUM_PASSES-1:0][BEAM_W-1:0] gapq_fill_urgent_beam,
  output logic                               fill_iss_valid,
  output logic [    ENTRY_W-1:0]             fill_iss_entry,
  output logic [      SEQ_W-1:0]             fill_iss_seq,
  input  logic                               iss_fill_take,
  output logic                               fill_trk_take,
  output logic                               fill_wr_busy
);

  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] eligible;
  logic [NUM_ENTRIES-1:0] reported;
  logic [ NUM_PASSES-1:0] urgent_pending;
  logic [ NUM_PASSES-1:0] urgent_current;
  logic                   urgent_any;
  logic [    ENTRY_W-1:0] urgent_entry;
  logic                   urgent_held;
  logic                   pick_found;
  logic [    ENTRY_W-1:0] pick_entry;
  logic                   pick_load;

  logic                   pick_valid_q;
  logic [    ENTRY_W-1:0] pick_entry_q;
  logic                   load_valid_q;
  logic [    ENTRY_W-1:0] load_entry_q;
  logic [      SEQ_W-1:0] load_hi_q;
  logic [      GAP_W-1:0] load_left_q;

  logic                   cur_valid_q;
  logic [    ENTRY_W-1:0] cur_entry_q;
  logic [NUM_ENTRIES-1:0] cur_select_q;
  logic [      SEQ_W-1:0] cur_seq_q;
  logic [      GAP_W-1:0] cur_left_q;
  logic                   cur_ready;
  logic                   cur_hold;
  logic                   cur_urgent;
  logic                   cur_ok;
  logic                   cur_preempt;
  logic                   cur_end;
  logic [     PASS_W-1:0] load_pass;
  logic [     PASS_W-1:0] cur_pass;
  logic [     BEAM_W-1:0] cur_beam;
  logic                   offer_taken;
  logic                   offer_load;

  logic                   offer_valid_q;
  logic [    ENTRY_W-1:0] offer_entry_q;
  logic [      SEQ_W-1:0] offer_seq_q;
  logic                   take_q;

  // Entries with samples still to write. The tracker counts a take one
  // cycle after the sample was offered, so a sample just reported is taken
  // off its count here. A fill held by its beam floor waits.
  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_pending
    assign reported[entry] = take_q && (offer_entry_q == ENTRY_W'(entry));
    assign pending[entry] = trk_fill_active[entry] && !trk_fill_cancel[entry] &&
                            (trk_fill_left[entry] != GAP_W'(reported[entry]));
    assign eligible[entry] = pending[entry] && !trk_fill_hold[entry];
  end

  // Match each urgent beam against the pending and held entries
  // A held fill still runs when it holds up the head of a gap queue, which
  // keeps the queues from waiting on each other across passes. The urgent
  // flags arrive late, so they gate only these per-pass terms and never the
  // scan over all entries or a select by the held entry.
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_urgent
    logic [NUM_BEAMS-1:0] pass_pending;

    assign pass_pending = pending[pass*NUM_BEAMS+:NUM_BEAMS];
    assign urgent_pending[pass] = gapq_fill_urgent[pass] &&
                                  pass_pending[gapq_fill_urgent_beam[pass]];
    assign urgent_current[pass] = (cur_pass == PASS_W'(pass)) &&
                                  (gapq_fill_urgent_beam[pass] == cur_beam);
  end

  // The fill that holds up the head of a gap queue goes first
  always_comb begin
    urgent_any   = 1'b0;
    urgent_entry = '0;
    urgent_held  = 1'b0;
    for (int pass = NUM_PASSES - 1; pass >= 0; pass--) begin
      if (urgent_pending[pass]) begin
        urgent_any   = 1'b1;
        urgent_entry = ENTRY_W'({PASS_W'(pass), gapq_fill_urgent_beam[pass]});
        urgent_held  = urgent_current[pass];
      end
    end
  end

  // Otherwise take the lowest entry
  // The scan leaves out the urgent exception to the hold. An urgent entry
  // that is pending is taken above, so the exception cannot change the pick.
  always_comb begin
    pick_found = urgent_any;
    pick_entry = urgent_entry;
    if (!urgent_any) begin
      for (int entry = NUM_ENTRIES - 1; entry >= 0; entry--) begin
        if (eligible[entry]) begin
          pick_found = 1'b1;
          pick_entry = ENTRY_W'(entry);
        end
      end
    end
  end

  // Pick, load and hold one entry at a time
  assign pick_load = !cur_valid_q && !pick_valid_q && !load_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
    end else if (ctrl_all_clear) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= pick_found;
      pick_entry_q <= pick_entry;
    end else if (pick_valid_q) begin
      pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_entry_q <= '0;
      load_hi_q <= '0;
      load_left_q <= '0;
    end else if (ctrl_all_clear) begin
      load_valid_q <= 1'b0;
      load_entry_q <= '0;
      load_hi_q <= '0;
      load_left_q <= '0;
    end else if (pick_valid_q) begin
      load_valid_q <= 1'b1;
      load_entry_q <= pick_entry_q;
      load_hi_q <= trk_fill_hi[pick_entry_q];
      load_left_q <= trk_fill_left[pick_entry_q];
    end else if (load_valid_q) begin
      load_valid_q <= 1'b0;
    end
  end

  // Split the loaded and held entries
  assign load_pass = load_entry_q[ENTRY_W-1:BEAM_W];
  assign cur_pass = cur_entry_q[ENTRY_W-1:BEAM_W];
  assign cur_beam = cur_entry_q[BEAM_W-1:0];

  // Select the flags of the held entry
  // The one-hot select turns the hold flags into an AND-OR instead of a mux
  // tree, and the urgent exception is matched by beam.
  assign cur_ready = |(cur_select_q & trk_fill_active & ~trk_fill_cancel);
  assign cur_hold = |(cur_select_q & trk_fill_hold);
  assign cur_urgent = |(gapq_fill_urgent & urgent_current);

  // Move the next sample of the held entry into the offer register
  assign cur_ok = cur_valid_q && cur_ready && (!cur_hold || cur_urgent) && (cur_left_q != '0);
  assign offer_taken = offer_valid_q && iss_fill_take;
  assign offer_load = cur_ok && !ctrl_all_halt && (!offer_valid_q || offer_taken);

  assign cur_preempt = urgent_any && !urgent_held;
  assign cur_end = !cur_ok || cur_preempt || (offer_load && (cur_left_q == GAP_W'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      cur_valid_q <= 1'b0;
    end else if (load_valid_q) begin
      cur_valid_q <= 1'b1;
    end else if (cur_valid_q && cur_end) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_entry_q  <= '0;
      cur_select_q <= '0;
      cur_seq_q    <= '0;
      cur_left_q   <= '0;
    end else if (ctrl_all_clear) begin
      cur_entry_q  <= '0;
      cur_select_q <= '0;
      cur_seq_q    <= '0;
      cur_left_q   <= '0;
    end else if (load_valid_q) begin
      cur_entry_q  <= load_entry_q;
      cur_select_q <= NUM_ENTRIES'(1) << load_entry_q;
      cur_seq_q    <= pass_wrap(load_hi_q - SEQ_W'(load_left_q), load_pass);
      cur_left_q   <= load_left_q;
    end else if (offer_load) begin
      cur_seq_q  <= pass_wrap(cur_seq_q + 1'b1, cur_pass);
      cur_left_q <= cur_left_q - 1'b1;
    end
  end

  // Offer one sample from a flop. The tracker counts it as taken in the next
  // cycle, so a cancel that arrives meanwhile still lets it be written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      offer_valid_q <= 1'b0;
    end else if (offer_load || offer_taken) begin
      offer_valid_q <= offer_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_entry_q <= '0;
      offer_seq_q   <= '0;
    end else if (ctrl_all_clear) begin
      offer_entry_q <= '0;
      offer_seq_q   <= '0;
    end else if (offer_load) begin
      offer_entry_q <= cur_entry_q;
      offer_seq_q   <= cur_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      take_q <= 1'b0;
    end else if (take_q || offer_load) begin
      take_q <= offer_load;
    end
  end

  assign fill_iss_valid = offer_valid_q;
  assign fill_iss_entry = offer_entry_q;
  assign fill_iss_seq   = offer_seq_q;
  assign fill_trk_take  = take_q;

  assign fill_wr_busy   = cur_valid_q || pick_valid_q || load_valid_q || offer_valid_q;

endmodule
