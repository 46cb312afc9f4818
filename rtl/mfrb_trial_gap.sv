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
  // A pending gap keeps only the low 16 bits of its first missing sample.
  input  logic [     SEQ_W-1:0] rw_trl_gap_seq,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [     SEQ_W-1:0] rw_trl_gap_next,
  input  logic                  ctx_gap_valid,
  input  logic [    BEAM_W-1:0] ctx_gap_beam,
  input  logic [     SEQ_W-1:0] ctx_gap_end,
  output logic                  gap_ctx_busy,
  output logic                  gap_ctx_done,
  output logic [GAP_DIST_W-1:0] gap_ctx_dist,
  output logic                  gap_chk_merge
);

  localparam int unsigned SHORT_W = 16;
  localparam int unsigned COUNT_W = GAP_PTR_W + 1;
  localparam logic [SEQ_W-1:0] DIST_MAX = SEQ_W'((1 << GAP_DIST_W) - 1);

  typedef logic signed [SHORT_W-1:0] short_t;

  // Pending gap, kept as the low bits of its first missing sample and of the
  // sample after it
  typedef struct packed {
    logic [SHORT_W-1:0] first;
    logic [SHORT_W-1:0] next;
  } pending_t;

  typedef enum logic [2:0] {
    LOOK_IDLE,
    LOOK_SELECT,
    LOOK_DECIDE,
    LOOK_READ,
    LOOK_COMPARE,
    LOOK_FINISH,
    LOOK_DONE
  } look_e;

  logic     [NUM_BEAMS-1:0][  COUNT_W-1:0] count_q;
  logic     [NUM_BEAMS-1:0][GAP_PTR_W-1:0] head_q;
  logic     [NUM_BEAMS-1:0][  SHORT_W-1:0] newest_first_q;
  logic     [NUM_BEAMS-1:0][    SEQ_W-1:0] newest_next_q;
  logic     [NUM_BEAMS-1:0]                known_q;
  logic     [NUM_BEAMS-1:0][    SEQ_W-1:0] last_q;
  logic     [NUM_BEAMS-1:0]                merge;
  logic     [NUM_BEAMS-1:0]                added;

  look_e                                   state_q;
  logic     [   BEAM_W-1:0]                beam_q;
  logic     [    SEQ_W-1:0]                end_q;
  logic     [  COUNT_W-1:0]                count_snap_q;
  logic     [    SEQ_W-1:0]                newest_snap_q;
  logic                                    taken_q;
  logic                                    flush_q;
  logic     [  SHORT_W-1:0]                taken_next_q;
  logic                                    known_sel_q;
  logic     [    SEQ_W-1:0]                last_sel_q;
  logic     [    SEQ_W-1:0]                dist_full;
  logic     [    SEQ_W-1:0]                last_new;

  logic                                    flush;
  short_t                                  ahead;
  logic                                    take;
  logic     [  COUNT_W-1:0]                pop_count;
  logic                                    ram_read;
  logic     [GAP_PTR_W-1:0]                read_ptr;
  pending_t                                read_entry;
  logic                                    ram_write;
  logic     [GAP_PTR_W-1:0]                write_ptr;
  pending_t                                write_entry;

  // Store every pending gap in one RAM, a ring of GAP_DEPTH entries a beam
  mfrb_ram_1r1w #(
    .DEPTH(NUM_BEAMS * GAP_DEPTH),
    .WIDTH($bits(pending_t))
  ) u_pending_ram (
    .clk  (clk),
    .re   (ram_read),
    .raddr({beam_q, read_ptr}),
    .rdata(read_entry),
    .we   (ram_write),
    .waddr({rw_trl_gap_beam, write_ptr}),
    .wdata(write_entry)
  );

  // Step through a lookup. The beam's state is copied first, then the queue
  // is flushed when every pending gap starts at or before the block end, or
  // else read from its oldest entry while the entries start at or before the
  // block end. Gaps pushed during a lookup lie after the block end, because
  // the block is durable.
  assign flush = (count_snap_q != '0) && !dist_full[SEQ_W-1];
  assign ahead = short_t'(end_q[SHORT_W-1:0] - read_entry.first);
  assign take = (state_q == LOOK_COMPARE) && !ahead[SHORT_W-1];

  always_comb begin
    pop_count = '0;
    if ((state_q == LOOK_DECIDE) && flush) begin
      pop_count = count_snap_q;
    end else if (take) begin
      pop_count = COUNT_W'(1);
    end
  end

  assign ram_read = ((state_q == LOOK_DECIDE) && (count_snap_q != '0) && !flush) ||
                    (state_q == LOOK_READ);
  assign read_ptr = head_q[beam_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOOK_IDLE;
    end else if (ctrl_all_clear) begin
      state_q <= LOOK_IDLE;
    end else begin
      case (state_q)
        LOOK_IDLE: begin
          if (ctx_gap_valid) begin
            state_q <= LOOK_SELECT;
          end
        end
        LOOK_SELECT: state_q <= LOOK_DECIDE;
        LOOK_DECIDE: state_q <= ram_read ? LOOK_COMPARE : LOOK_FINISH;
        LOOK_READ: state_q <= LOOK_COMPARE;
        LOOK_COMPARE: begin
          state_q <= (take && (count_q[beam_q] != COUNT_W'(1))) ? LOOK_READ : LOOK_FINISH;
        end
        LOOK_FINISH: state_q <= LOOK_DONE;
        default: state_q <= LOOK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_gap_valid && (state_q == LOOK_IDLE)) begin
      beam_q <= ctx_gap_beam;
      end_q  <= ctx_gap_end;
    end
    if (state_q == LOOK_SELECT) begin
      count_snap_q  <= count_q[beam_q];
      newest_snap_q <= newest_next_q[beam_q];
      known_sel_q   <= known_q[beam_q];
      last_sel_q    <= last_q[beam_q];
    end
    if (state_q == LOOK_DECIDE) begin
      taken_q <= 1'b0;
      flush_q <= flush;
    end
    if (take) begin
      taken_q <= 1'b1;
      taken_next_q <= read_entry.next;
    end
    if ((state_q == LOOK_FINISH) && (flush_q || taken_q)) begin
      known_sel_q <= 1'b1;
      last_sel_q  <= last_new;
    end
  end

  // Rebuild the full last missing sample of the newest gap taken from the
  // block end, which lies within 2^15 samples of it
  assign last_new = flush_q ? (newest_snap_q - 1'b1) :
      (end_q - SEQ_W'(short_t'(end_q[SHORT_W-1:0] - taken_next_q + 1'b1)));

  // Measure the distance from the block end back to the last missing sample.
  // In the decide step the same subtractor tells whether the newest gap ends
  // at or before the block end. A gap that reaches past the block end counts
  // as distance 0.
  assign dist_full = (state_q == LOOK_DECIDE) ? (end_q - newest_snap_q + 1'b1) : (end_q - last_sel_q);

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

  assign gap_ctx_busy = state_q != LOOK_IDLE;
  assign gap_ctx_done = state_q == LOOK_DONE;

  // Queue the gaps of each beam. A gap that starts less than the shortest
  // span after the newest entry ends extends that entry, because every
  // block end in between is gapped in every group either way. A lag fill of
  // one sample a period thus takes one entry. The newest entry is not
  // extended during a lookup of its beam, because the lookup may have read
  // it already. A gap that finds the queue full extends the newest entry
  // anyway, which can only widen what a block sees as gapped.
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic push;
    logic looked;
    logic [COUNT_W-1:0] pop;
    logic [COUNT_W-1:0] left;
    short_t apart;
    logic extend;

    assign push = rw_trl_gap_valid && (rw_trl_gap_beam == BEAM_W'(beam));
    assign looked = (ctx_gap_valid && (state_q == LOOK_IDLE) && (ctx_gap_beam == BEAM_W'(beam))) ||
                    ((state_q != LOOK_IDLE) && (beam_q == BEAM_W'(beam)));
    assign pop = (beam_q == BEAM_W'(beam)) ? pop_count : '0;
    assign left = count_q[beam] - pop;
    assign apart = short_t'(rw_trl_gap_seq[SHORT_W-1:0] - newest_next_q[beam][SHORT_W-1:0]);
    assign extend = push && (left != '0) && !looked && !apart[SHORT_W-1] &&
                    (apart < short_t'(GAP_SPAN_MIN));
    assign merge[beam] = push && !extend && (left == COUNT_W'(GAP_DEPTH));
    assign added[beam] = push && !extend && !merge[beam];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[beam] <= '0;
        head_q[beam]  <= '0;
      end else if (ctrl_all_clear) begin
        count_q[beam] <= '0;
        head_q[beam]  <= '0;
      end else begin
        if (push || (pop != '0)) begin
          count_q[beam] <= left + COUNT_W'(added[beam]);
        end
        if (pop != '0) begin
          head_q[beam] <= head_q[beam] + GAP_PTR_W'(pop);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        newest_next_q[beam] <= rw_trl_gap_next;
        if (added[beam]) begin
          newest_first_q[beam] <= rw_trl_gap_seq[SHORT_W-1:0];
        end
      end
    end

    // Record the last missing sample of the newest gap taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_q[beam] <= 1'b0;
      end else if (ctrl_all_clear) begin
        known_q[beam] <= 1'b0;
      end else if ((state_q == LOOK_FINISH) && (beam_q == BEAM_W'(beam)) && (flush_q || taken_q)) begin
        known_q[beam] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if ((state_q == LOOK_FINISH) && (beam_q == BEAM_W'(beam)) && (flush_q || taken_q)) begin
        last_q[beam] <= last_new;
      end
    end
  end

  // Write a new gap behind the newest entry, or rewrite the newest entry
  // when the gap extends it. New entries go to head plus count, which no
  // pop in the same cycle moves.
  always_comb begin
    ram_write = rw_trl_gap_valid;
    write_ptr = head_q[rw_trl_gap_beam] + GAP_PTR_W'(count_q[rw_trl_gap_beam]);
    write_entry = '{first: rw_trl_gap_seq[SHORT_W-1:0], next: rw_trl_gap_next[SHORT_W-1:0]};
    if (!added[rw_trl_gap_beam]) begin
      write_ptr = write_ptr - 1'b1;
      write_entry.first = newest_first_q[rw_trl_gap_beam];
    end
  end

  assign gap_chk_merge = |merge;

endmodule
