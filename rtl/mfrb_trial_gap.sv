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
  // verilator lint_off UNUSEDSIGNAL
  // A pending gap keeps only its low 16 bits, because it lies within 2^15
  // samples of the block that takes it.
  input  logic [     SEQ_W-1:0] rw_trl_gap_seq,
  input  logic [     SEQ_W-1:0] rw_trl_gap_next,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                  ctx_gap_valid,
  input  logic [    BEAM_W-1:0] ctx_gap_beam,
  input  logic [     SEQ_W-1:0] ctx_gap_end,
  output logic [GAP_DIST_W-1:0] gap_ctx_dist,
  output logic                  gap_chk_merge
);

  localparam int unsigned SHORT_W = 16;
  localparam int unsigned COUNT_W = $clog2(GAP_QUEUE + 1);
  localparam logic [SEQ_W-1:0] DIST_MAX = SEQ_W'((1 << GAP_DIST_W) - 1);

  typedef logic signed [SHORT_W-1:0] short_t;

  // Pending gap of a beam, kept as the low bits of its first missing sample
  // and of the sample after it
  typedef struct packed {
    logic [SHORT_W-1:0] first;
    logic [SHORT_W-1:0] next;
  } pending_t;

  logic     [NUM_BEAMS-1:0][  COUNT_W-1:0] count_q;
  pending_t [NUM_BEAMS-1:0][GAP_QUEUE-1:0] pending_q;
  logic     [NUM_BEAMS-1:0]                known_q;
  logic     [NUM_BEAMS-1:0][    SEQ_W-1:0] last_q;
  logic     [NUM_BEAMS-1:0]                merge;

  logic                                    look_s1;
  logic     [   BEAM_W-1:0]                beam_s1;
  logic     [    SEQ_W-1:0]                end_s1;
  logic     [  COUNT_W-1:0]                count_s1;
  pending_t [GAP_QUEUE-1:0]                pending_s1;
  logic                                    known_s1;
  logic     [    SEQ_W-1:0]                last_s1;
  logic     [  COUNT_W-1:0]                take_s1;
  // verilator lint_off UNUSEDSIGNAL
  // Only the end of the newest gap taken is needed.
  pending_t                                newest_s1;
  // verilator lint_on UNUSEDSIGNAL

  logic                                    look_s2;
  logic     [   BEAM_W-1:0]                beam_s2;
  logic     [  COUNT_W-1:0]                take_s2;
  short_t                                  pop_dist_s2;
  logic     [    SEQ_W-1:0]                pop_last_s2;
  logic     [    SEQ_W-1:0]                old_dist_s2;
  logic                                    known_s2;
  logic     [    SEQ_W-1:0]                dist_s2;

  // Take a snapshot of the beam's gaps when a block arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_s1 <= 1'b0;
      look_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      look_s1 <= 1'b0;
      look_s2 <= 1'b0;
    end else begin
      look_s1 <= ctx_gap_valid;
      look_s2 <= look_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_gap_valid) begin
      beam_s1    <= ctx_gap_beam;
      end_s1     <= ctx_gap_end;
      count_s1   <= count_q[ctx_gap_beam];
      pending_s1 <= pending_q[ctx_gap_beam];
      known_s1   <= known_q[ctx_gap_beam];
      last_s1    <= last_q[ctx_gap_beam];
    end
  end

  // Find the pending gaps that start at or before the block end. They are
  // in order, so they form a prefix of the queue.
  always_comb begin
    take_s1   = '0;
    newest_s1 = pending_s1[0];
    for (int entry = 0; entry < GAP_QUEUE; entry++) begin
      short_t ahead;
      ahead = short_t'(end_s1[SHORT_W-1:0] - pending_s1[entry].first);
      if ((COUNT_W'(entry) < count_s1) && !ahead[SHORT_W-1] && (take_s1 == COUNT_W'(entry))) begin
        take_s1   = COUNT_W'(entry + 1);
        newest_s1 = pending_s1[entry];
      end
    end
  end

  // Measure the distance back to the last missing sample, from the newest
  // gap taken and from the one recorded earlier
  always_ff @(posedge clk) begin
    if (look_s1) begin
      beam_s2 <= beam_s1;
      take_s2 <= take_s1;
      pop_dist_s2 <= short_t'(end_s1[SHORT_W-1:0] - newest_s1.next + 1'b1);
      pop_last_s2 <= end_s1 - SEQ_W'(short_t'(end_s1[SHORT_W-1:0] - newest_s1.next + 1'b1));
      old_dist_s2 <= end_s1 - last_s1;
      known_s2 <= known_s1;
    end
  end

  // Saturate the distance. A gap that reaches past the block end counts
  // as distance 0, which a block of another pass with the same end can see
  // in the recorded sample.
  always_comb begin
    if (take_s2 != '0) begin
      dist_s2 = pop_dist_s2[SHORT_W-1] ? '0 : SEQ_W'(pop_dist_s2);
    end else if (known_s2) begin
      dist_s2 = old_dist_s2[SEQ_W-1] ? '0 : old_dist_s2;
    end else begin
      dist_s2 = DIST_MAX;
    end
  end

  assign gap_ctx_dist = (dist_s2 > DIST_MAX) ? GAP_DIST_W'(DIST_MAX) : GAP_DIST_W'(dist_s2);

  // Queue the gaps of each beam and retire the ones taken. A gap that
  // continues the newest entry extends it, so a lag fill of one sample a
  // period takes one entry. An entry is not extended while its beam is
  // being looked up, because the lookup takes the entry's end from its
  // snapshot. A gap that finds the queue full extends the newest entry
  // anyway, which can only widen what a block sees as gapped.
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic push;
    logic looked;
    logic [COUNT_W-1:0] pop;
    logic [COUNT_W-1:0] left;
    logic [COUNT_W-1:0] newest;
    logic extend;
    pending_t [GAP_QUEUE-1:0] shifted;

    assign push = rw_trl_gap_valid && (rw_trl_gap_beam == BEAM_W'(beam));
    assign looked = (ctx_gap_valid && (ctx_gap_beam == BEAM_W'(beam))) ||
                    (look_s1 && (beam_s1 == BEAM_W'(beam))) ||
                    (look_s2 && (beam_s2 == BEAM_W'(beam)));
    assign pop = (look_s2 && (beam_s2 == BEAM_W'(beam))) ? take_s2 : '0;
    assign left = count_q[beam] - pop;
    assign newest = left - 1'b1;
    assign extend = push && (left != '0) && !looked &&
                    (shifted[newest].next == rw_trl_gap_seq[SHORT_W-1:0]);
    assign merge[beam] = push && !extend && (left == COUNT_W'(GAP_QUEUE));

    always_comb begin
      shifted = pending_q[beam];
      for (int entry = 0; entry < GAP_QUEUE; entry++) begin
        if ((entry + int'(pop)) < GAP_QUEUE) begin
          shifted[entry] = pending_q[beam][entry+int'(pop)];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[beam] <= '0;
      end else if (ctrl_all_clear) begin
        count_q[beam] <= '0;
      end else if (push || (pop != '0)) begin
        count_q[beam] <= left + COUNT_W'(push && !extend && (left != COUNT_W'(GAP_QUEUE)));
      end
    end

    always_ff @(posedge clk) begin
      if (push || (pop != '0)) begin
        pending_q[beam] <= shifted;
        if (extend || merge[beam]) begin
          pending_q[beam][newest].next <= rw_trl_gap_next[SHORT_W-1:0];
        end else if (push) begin
          pending_q[beam][left] <= '{
              first: rw_trl_gap_seq[SHORT_W-1:0],
              next: rw_trl_gap_next[SHORT_W-1:0]
          };
        end
      end
    end

    // Record the last missing sample of the newest gap taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        known_q[beam] <= 1'b0;
      end else if (pop != '0) begin
        known_q[beam] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (pop != '0) begin
        last_q[beam] <= pop_last_s2;
      end
    end
  end

  assign gap_chk_merge = |merge;

endmodule
