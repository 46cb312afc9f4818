// Off-chip FDMT ring read runs

module mfrb_fdmt_off_ring
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      clear,
  input  logic                      ctrl_all_halt,
  input  logic                      ctx_valid,
  input  off_ctx_t                  ctx,
  output logic                      ctx_ready,
  input  logic       [PF_CNT_W-1:0] loaded_pairs,
  output logic                      pair_we,
  output logic       [    PF_W-1:0] pair_addr,
  output off_pair_t                 pair_info,
  output logic       [PF_CNT_W-1:0] swept_pairs,
  output logic                      off_mm_rd_valid,
  output mm_rd_req_t                off_mm_rd_req,
  input  logic                      mm_off_rd_ready,
  output logic                      run_valid,
  output off_run_t                  run,
  input  logic                      run_ready,
  output logic                      busy
);

  localparam int unsigned WALK_DEPTH = 4;
  localparam int unsigned WALK_STAGES = 2;
  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned REQ_STAGES = 4;
  localparam int unsigned DESC_DEPTH = 64;
  localparam int unsigned SLOT_BEATS_W = SLOT_OFF_W;
  localparam logic [ITER_W-1:0] ITER_LAST = ITER_W'(NUM_ITERATIONS);

  // Pair with its iteration's ring geometry
  typedef struct packed {
    off_pair_t info;
    logic [PAIR_W-1:0] pair;
    logic [PF_CNT_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] depth;
    logic [SLOT_BEATS_W-1:0] slot_beats;
    logic [MEM_ADDR_W-1:0] ring_base;
  } walk_t;

  // Pair and geometry before its tile lags are read
  typedef struct packed {
    logic last;
    logic [PAIR_W-1:0] pair;
    logic [PF_CNT_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] depth;
    logic [SLOT_BEATS_W-1:0] slot_beats;
    logic [MEM_ADDR_W-1:0] ring_base;
  } walk_s1_t;

  // Ring geometry of the open runs
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] depth;
    logic [SLOT_BEATS_W-1:0] slot_beats;
    logic [MEM_ADDR_W-1:0] ring_base;
  } geom_t;

  // Run on its way to a request
  typedef struct packed {
    off_run_t run;
    logic [PAIR_W-1:0] pair;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] depth;
    logic [SLOT_BEATS_W-1:0] slot_beats;
    logic [MEM_ADDR_W-1:0] ring_base;
  } emit_t;

  typedef struct packed {
    mm_rd_req_t req;
    off_run_t   run;
  } req_t;

  // Walker state
  logic                                                active_q;
  off_ctx_t                                            ctx_q;
  logic     [              ITER_W-1:0]                 iter_q;
  logic     [              PAIR_W-1:0]                 pair_q;
  logic     [              PAIR_W-1:0]                 pairs_q;
  logic     [            PF_CNT_W-1:0]                 count_q;
  logic                                                walk_issue;
  logic                                                walk_room;
  logic     [           WALK_STAGES:1]                 walk_valid_q;
  walk_s1_t                                            walk_s1_q;
  logic     [               LANES-1:0][RING_ROW_W-1:0] row_s1_q;
  logic                                                odd_s1_q;
  logic     [               LAG_W-1:0]                 limit_s1_q;
  walk_t                                               walk_s2_q;
  logic     [$clog2(WALK_DEPTH+1)-1:0]                 walk_level;
  logic                                                head_valid;
  walk_t                                               head;
  logic                                                head_pop;

  // Run state
  logic     [               MAX_LAG:1]                 open_q;
  logic     [               MAX_LAG:1][    PAIR_W-1:0] start_q;
  logic     [               MAX_LAG:1][      PF_W-1:0] start_count_q;
  logic                                                flush_q;
  logic     [              PAIR_W-1:0]                 end_q;
  geom_t                                               geom_q;
  logic     [               MAX_LAG:1]                 need;
  logic     [               MAX_LAG:1]                 closing;
  logic     [               LAG_W-1:0]                 close_lag;
  logic                                                close_any;
  logic                                                emit;
  logic                                                emit_room;
  emit_t                                               emit_data;
  logic     [            PF_CNT_W-1:0]                 swept_q;

  // Request pipeline
  logic     [            REQ_STAGES:1]                 req_valid_q;
  emit_t                                               req_s1_q;
  off_run_t                                            run_s2_q;
  logic     [          SLOT_OFF_W-1:0]                 slot_beats_s2_q;
  logic     [              SLOT_W-1:0]                 slot_s2_q;
  logic     [          MEM_ADDR_W-1:0]                 base_s2_q;
  off_run_t                                            run_s3_q;
  logic     [          SLOT_OFF_W-1:0]                 offset_s3_q;
  logic     [          MEM_ADDR_W-1:0]                 base_s3_q;
  req_t                                                req_s4_q;
  logic     [ $clog2(REQ_DEPTH+1)-1:0]                 req_level;
  logic                                                req_head_valid;
  req_t                                                req_head;
  logic                                                offer_q;
  logic                                                desc_ready;
  logic     [$clog2(DESC_DEPTH+1)-1:0]                 desc_level;
  logic                                                issue;
  logic                                                walk_ready;
  logic                                                req_ready;
  logic                                                ring_unused;

  // Take the next block once its slots are known
  assign ctx_ready = !active_q;

  // Walk the pairs of every off-chip iteration, at most a window ahead of
  // the loader so that every request has room waiting for it
  assign walk_room = (PF_CNT_W'(count_q - loaded_pairs) < PF_CNT_W'(PF_PAIRS)) &&
      (32'(walk_level) + $countones(
      walk_valid_q
  ) < WALK_DEPTH);
  assign walk_issue = active_q && walk_room && !ctrl_all_halt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
    end else if (clear) begin
      active_q <= 1'b0;
      count_q  <= '0;
    end else if ((ctx_valid && !active_q) || walk_issue) begin
      if (!active_q) begin
        active_q <= 1'b1;
      end else begin
        active_q <= !((pair_q == pairs_q - 1'b1) && (iter_q == ITER_LAST));
        count_q  <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid && !active_q) begin
      ctx_q   <= ctx;
      iter_q  <= ITER_W'(ONCHIP_LAST[ctx.blk.pass] + 1);
      pairs_q <= tab_high_pairs(ctx.blk.pass, ITER_W'(ONCHIP_LAST[ctx.blk.pass] + 1));
      pair_q  <= '0;
    end else if (walk_issue) begin
      if (pair_q == pairs_q - 1'b1) begin
        iter_q  <= iter_q + 1'b1;
        pair_q  <= '0;
        pairs_q <= tab_high_pairs(ctx_q.blk.pass, iter_q + 1'b1);
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
    end else if (clear) begin
      walk_valid_q <= '0;
    end else if (walk_issue || (walk_valid_q != '0)) begin
      walk_valid_q <= {walk_valid_q[WALK_STAGES-1:1], walk_issue};
    end
  end

  // Stage 1, address the slot table rows of the pair
  always_ff @(posedge clk) begin
    if (walk_issue) begin
      walk_s1_q.last <= pair_q == pairs_q - 1'b1;
      walk_s1_q.pair <= pair_q;
      walk_s1_q.count <= count_q;
      walk_s1_q.slot <= ctx_q.slot[iter_q];
      walk_s1_q.depth <= SLOT_W'(RING_DEPTH[ctx_q.blk.pass][iter_q]);
      walk_s1_q.slot_beats <= SLOT_BEATS_W'(tab_slot_beats(ctx_q.blk.pass, iter_q));
      walk_s1_q.ring_base <= ctx_q.ring_base[iter_q];
      limit_s1_q <= ctx_q.valid_lags;
      for (int l = 0; l < LANES; l++) begin
        row_s1_q[l] <= RING_ROW_W'(HIGH_BASE[ctx_q.blk.pass][iter_q]) + RING_ROW_W'({pair_q, 1'b0}) +
            RING_ROW_W'(l);
      end
      odd_s1_q <= {pair_q, 1'b1} < (PAIR_W + 1)'(HIGH_TOTAL[ctx_q.blk.pass][iter_q]);
    end
  end

  // Stage 2, read the tile lags and drop those never written since the
  // first block
  always_ff @(posedge clk) begin
    if (walk_valid_q[1]) begin
      walk_s2_q.info.last <= walk_s1_q.last;
      walk_s2_q.pair <= walk_s1_q.pair;
      walk_s2_q.count <= walk_s1_q.count;
      walk_s2_q.slot <= walk_s1_q.slot;
      walk_s2_q.depth <= walk_s1_q.depth;
      walk_s2_q.slot_beats <= walk_s1_q.slot_beats;
      walk_s2_q.ring_base <= walk_s1_q.ring_base;
      for (int l = 0; l < LANES; l++) begin
        logic [LAG_W-1:0] first;
        logic [LAG_W-1:0] final_lag;
        first = LAG_W'(RING_SLOT_FIRST[row_s1_q[l]]);
        final_lag = LAG_W'(RING_SLOT_LAST[row_s1_q[l]]);
        if (final_lag > limit_s1_q) final_lag = limit_s1_q;
        if (l == 1 && !odd_s1_q) begin
          first = LAG_W'(1);
          final_lag = '0;
        end
        walk_s2_q.info.first[l] <= first;
        walk_s2_q.info.final_lag[l] <= final_lag;
      end
    end
  end

  mfrb_fdmt_off_fifo #(
    .WIDTH($bits(walk_t)),
    .DEPTH(WALK_DEPTH)
  ) u_walk_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (walk_valid_q[WALK_STAGES]),
    .in_ready (walk_ready),
    .in_data  (walk_s2_q),
    .out_valid(head_valid),
    .out_ready(head_pop),
    .out_data (head),
    .level    (walk_level)
  );

  // Find the lags that close at this pair, either because the pair does
  // not need them or because the run reached its longest length
  always_comb begin
    for (int j = 1; j <= MAX_LAG; j++) begin
      need[j] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        need[j] |= (LAG_W'(j) >= head.info.first[l]) && (LAG_W'(j) <= head.info.final_lag[l]);
      end
    end
    if (flush_q) begin
      closing = open_q;
    end else if ((head.pair & PAIR_W'(RUN_MAX - 1)) == '0) begin
      closing = open_q;
    end else begin
      closing = open_q & ~need;
    end
    close_any = closing != '0;
    close_lag = '0;
    for (int j = MAX_LAG; j >= 1; j--) begin
      if (closing[j]) close_lag = LAG_W'(j);
    end
  end

  assign emit_room = 32'(req_level) + $countones(req_valid_q) < REQ_DEPTH;
  assign emit = emit_room && close_any && (flush_q || head_valid);
  assign head_pop = head_valid && !flush_q && !close_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      flush_q <= 1'b0;
      swept_q <= '0;
    end else if (clear) begin
      open_q  <= '0;
      flush_q <= 1'b0;
      swept_q <= '0;
    end else if (emit || head_pop || flush_q) begin
      if (emit) begin
        open_q[close_lag] <= 1'b0;
      end else if (head_pop) begin
        open_q  <= open_q | need;
        flush_q <= head.info.last;
        swept_q <= swept_q + 1'b1;
      end else if (!close_any) begin
        flush_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      geom_q.slot <= head.slot;
      geom_q.depth <= head.depth;
      geom_q.slot_beats <= head.slot_beats;
      geom_q.ring_base <= head.ring_base;
      end_q <= head.pair + 1'b1;
      for (int j = 1; j <= MAX_LAG; j++) begin
        if (need[j] && !open_q[j]) begin
          start_q[j] <= head.pair;
          start_count_q[j] <= PF_W'(head.count);
        end
      end
    end
  end

  // Publish the pair for the data side and the loader
  assign pair_we = head_pop;
  assign pair_addr = PF_W'(head.count);
  assign pair_info = head.info;
  assign swept_pairs = swept_q;

  // Turn a closed lag into a run
  always_comb begin
    emit_data.run.pair = start_count_q[close_lag];
    emit_data.run.lag = close_lag;
    emit_data.run.beats = RUN_W'(PAIR_W'((flush_q ? end_q : head.pair) - start_q[close_lag]));
    emit_data.pair = start_q[close_lag];
    emit_data.slot = geom_q.slot;
    emit_data.depth = geom_q.depth;
    emit_data.slot_beats = geom_q.slot_beats;
    emit_data.ring_base = geom_q.ring_base;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
    end else if (clear) begin
      req_valid_q <= '0;
    end else if (emit || (req_valid_q != '0)) begin
      req_valid_q <= {req_valid_q[REQ_STAGES-1:1], emit};
    end
  end

  // Stage 1, take the closed run
  always_ff @(posedge clk) begin
    if (emit) begin
      req_s1_q <= emit_data;
    end
  end

  // Stage 2, find the slot the lag points at
  always_ff @(posedge clk) begin
    if (req_valid_q[1]) begin
      run_s2_q <= req_s1_q.run;
      slot_beats_s2_q <= req_s1_q.slot_beats;
      slot_s2_q <= lag_slot(req_s1_q.slot, req_s1_q.run.lag, req_s1_q.depth);
      base_s2_q <= req_s1_q.ring_base + MEM_ADDR_W'(req_s1_q.pair);
    end
  end

  // Stage 3, scale the slot to beats
  always_ff @(posedge clk) begin
    if (req_valid_q[2]) begin
      run_s3_q <= run_s2_q;
      offset_s3_q <= SLOT_OFF_W'(slot_s2_q * slot_beats_s2_q);
      base_s3_q <= base_s2_q;
    end
  end

  // Stage 4, form the request
  always_ff @(posedge clk) begin
    if (req_valid_q[3]) begin
      req_s4_q.req.addr <= base_s3_q + MEM_ADDR_W'(offset_s3_q);
      req_s4_q.req.len <= MM_REQ_LEN_W'(run_s3_q.beats - 1'b1);
      req_s4_q.run <= run_s3_q;
    end
  end

  mfrb_fdmt_off_fifo #(
    .WIDTH($bits(req_t)),
    .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (req_valid_q[REQ_STAGES]),
    .in_ready (req_ready),
    .in_data  (req_s4_q),
    .out_valid(req_head_valid),
    .out_ready(issue),
    .out_data (req_head),
    .level    (req_level)
  );

  // Issue a request only with room for its run. Under halt no new request
  // is offered, but one already offered is held until it is taken.
  assign off_mm_rd_valid = req_head_valid && (offer_q || (desc_ready && !ctrl_all_halt));
  assign off_mm_rd_req = req_head.req;
  assign issue = off_mm_rd_valid && mm_off_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (clear) begin
      offer_q <= 1'b0;
    end else if (off_mm_rd_valid || offer_q) begin
      offer_q <= off_mm_rd_valid && !mm_off_rd_ready;
    end
  end

  mfrb_fdmt_off_fifo #(
    .WIDTH($bits(off_run_t)),
    .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (issue),
    .in_ready (desc_ready),
    .in_data  (req_head.run),
    .out_valid(run_valid),
    .out_ready(run_ready),
    .out_data (run),
    .level    (desc_level)
  );

  // The queues fill only against credits, and a context or run carries
  // more than the walk needs
  assign ring_unused = walk_ready || req_ready || (|ctx_q.blk) || (|ctx_q.slot_off);

  assign busy = active_q || (walk_valid_q != '0) || head_valid || flush_q || (open_q != '0) ||
      (req_valid_q != '0) || req_head_valid || (desc_level != '0);

endmodule
