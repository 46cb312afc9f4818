// Off-chip FDMT engine

module mfrb_fdmt_off
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     ctrl_all_halt,
  input  logic                     ctrl_all_clear,
  input  logic        [PAGE_W-1:0] ctrl_off_fdmt_base,
  input  logic                     on_off_valid,
  input  fdmt_row_t                on_off_row,
  output logic                     off_on_ready,
  output logic                     off_mm_rd_valid,
  output mm_rd_req_t               off_mm_rd_req,
  input  logic                     mm_off_rd_ready,
  input  logic                     mm_off_rd_valid,
  input  mm_rd_data_t              mm_off_rd_data,
  output logic                     off_mm_wr_valid,
  output mm_wr_beat_t              off_mm_wr_beat,
  input  logic                     mm_off_wr_ready,
  input  logic                     mm_off_wr_done,
  input  logic                     mm_off_wr_done_err,
  output logic                     fdmt_trl_valid,
  output fdmt_row_t                fdmt_trl_row,
  input  logic                     trl_fdmt_ready,
  output logic                     off_sch_done_valid,
  output fdmt_blk_t                off_sch_done_blk,
  output logic                     off_ctrl_idle
);

  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned PIPE_SLACK = 16;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MARK_W = 8;
  localparam int unsigned WORDS = LANES * BLOCK_LEN;

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_SLOT,
    IN_LOAD,
    IN_NEXT
  } in_state_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic block_end;
    logic [LANES-1:0] valid;
    logic [LANES-1:0][ROW_W-1:0] row;
    logic [LANES-1:0][ROW_DATA_W-1:0] data;
  } out_entry_t;

  logic                                              clear;

  // Block contexts
  off_ctx_t       [    NUM_CTX-1:0]                  ctx_q;
  logic           [    NUM_CTX-1:0]                  ctx_used_q;
  logic           [    NUM_CTX-1:0]                  ctx_ready_q;
  logic           [    NUM_CTX-1:0]                  ctx_loaded_q;
  logic           [    NUM_CTX-1:0]                  ctx_rows_done_q;
  logic           [      CTX_W-1:0]                  alloc_ptr_q;
  logic           [      CTX_W-1:0]                  sweep_ptr_q;
  logic           [      CTX_W-1:0]                  seq_ptr_q;
  logic           [      CTX_W-1:0]                  done_ptr_q;
  logic                                              slot_busy;
  logic                                              slot_valid;
  off_ctx_t                                          slot_ctx;
  logic                                              alloc;
  logic                                              sweep_take;

  // Input rows
  in_state_e                                         in_state_q;
  logic           [      CTX_W-1:0]                  in_ctx_q;
  logic           [      SUB_W-1:0]                  in_sub_q;
  logic           [      DELAY_W:0]                  in_left_q;
  logic                                              in_odd_q;
  logic                                              in_waiting_q;
  logic                                              in_half;
  logic                                              in_open;
  logic                                              in_take;
  logic                                              in_high;

  // Sequencer and lanes
  logic                                              seq_start;
  logic                                              seq_ready;
  logic                                              seq_last_iter;
  logic                                              seq_half;
  logic                                              op_valid;
  off_op_t                                           op;
  logic                                              op_ready;
  logic                                              out_room;
  logic                                              rec_valid;
  off_rec_t                                          rec;
  logic                                              rec_ready;
  logic                                              buf_rd_en;
  logic                                              buf_rd_half;
  logic           [      LANES-1:0][BANK_ADDR_W-1:0] buf_rd_addr;
  logic           [      LANES-1:0][ ROW_DATA_W-1:0] buf_rd_data;
  logic           [      LANES-1:0]                  buf_wr_en;
  logic                                              buf_wr_half;
  logic           [      LANES-1:0][BANK_ADDR_W-1:0] buf_wr_addr;
  logic           [      LANES-1:0][ ROW_DATA_W-1:0] buf_wr_data;
  logic                                              res_valid;
  off_res_t                                          res;
  logic                                              lanes_busy;
  logic                                              lanes_busy_store;
  logic                                              lanes_held;

  // Encoder and beat former
  logic                                              enc_valid;
  logic           [    SCALE_W-1:0]                  enc_scale;
  logic           [      WORDS-1:0][FDMT_WORD_W-1:0] enc_word;
  off_tile_meta_t                                    enc_meta;
  off_tile_meta_t [            2:0]                  enc_meta_q;
  logic           [            2:0]                  enc_stage_q;
  logic                                              enc_out_valid;
  logic           [      WORDS-1:0][     CODE_W-1:0] enc_code;
  logic                                              code_valid;
  logic           [ AXI_DATA_W-1:0]                  code_data;
  logic                                              code_ready;
  logic                                              beat_room;
  logic                                              write_busy;
  logic                                              write_quiet;

  // Ring reads
  logic                                              sweep_ctx_valid;
  logic                                              sweep_ctx_ready;
  logic           [   PF_CNT_W-1:0]                  loaded_pairs;
  logic           [   PF_CNT_W-1:0]                  swept_pairs;
  logic                                              pair_we;
  logic           [       PF_W-1:0]                  pair_addr;
  off_pair_t                                         pair_info;
  logic                                              run_valid;
  off_run_t                                          run;
  logic                                              run_ready;
  logic                                              ring_busy;
  logic                                              prefetch_busy;

  // Reported rows and completion
  out_entry_t                                        out_in;
  logic           [OUT_LEVEL_W-1:0]                  out_level;
  logic                                              out_head_valid;
  out_entry_t                                        out_head;
  logic                                              out_pop;
  logic                                              out_lane_q;
  logic                                              out_take;
  logic           [     MARK_W-1:0]                  marks_q;
  logic           [     MARK_W-1:0]                  marks_needed;
  logic                                              block_done;
  logic                                              done_err_unused;
  logic                                              out_in_ready;

  assign clear = ctrl_all_clear;

  // Allocate a context when a new block shows up at the input. Under halt the
  // engine allocates, loads and starts nothing, and its lanes take no new
  // operation. The on-chip engine runs on under halt, so without this its
  // rows would restart the encoder or the lanes after the idle was reported.
  assign alloc = (in_state_q == IN_IDLE) && on_off_valid && !ctx_used_q[alloc_ptr_q] && !slot_busy &&
      !in_waiting_q && !ctrl_all_halt;

  mfrb_fdmt_off_slot u_slot (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .fdmt_base  (ctrl_off_fdmt_base),
    .alloc_valid(alloc),
    .alloc_blk  (on_off_row.blk),
    .alloc_busy (slot_busy),
    .ctx_valid  (slot_valid),
    .ctx        (slot_ctx)
  );

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      ctx_q[in_ctx_q] <= slot_ctx;
    end
  end

  // Track each context from allocation to completion. The ready and loaded
  // flags drop as the sweep and the sequencer take the context, because while
  // write completions are held back every context stays in use and both
  // pointers come round to the oldest one before it is done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_used_q <= '0;
      ctx_ready_q <= '0;
      ctx_loaded_q <= '0;
      ctx_rows_done_q <= '0;
    end else if (clear) begin
      ctx_used_q <= '0;
      ctx_ready_q <= '0;
      ctx_loaded_q <= '0;
      ctx_rows_done_q <= '0;
    end else if (alloc || slot_valid || sweep_take || (in_take && on_off_row.last) || seq_start ||
                 out_take || block_done) begin
      if (alloc) begin
        ctx_used_q[alloc_ptr_q] <= 1'b1;
        ctx_ready_q[alloc_ptr_q] <= 1'b0;
        ctx_loaded_q[alloc_ptr_q] <= 1'b0;
        ctx_rows_done_q[alloc_ptr_q] <= 1'b0;
      end
      if (slot_valid) begin
        ctx_ready_q[in_ctx_q] <= 1'b1;
      end
      if (sweep_take) begin
        ctx_ready_q[sweep_ptr_q] <= 1'b0;
      end
      if (in_take && on_off_row.last) begin
        ctx_loaded_q[in_ctx_q] <= 1'b1;
      end
      if (seq_start) begin
        ctx_loaded_q[seq_ptr_q] <= 1'b0;
      end
      if (out_take && fdmt_trl_row.last) begin
        ctx_rows_done_q[out_head.ctx] <= 1'b1;
      end
      if (block_done) begin
        ctx_used_q[done_ptr_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      sweep_ptr_q <= '0;
      seq_ptr_q   <= '0;
      done_ptr_q  <= '0;
    end else if (clear) begin
      alloc_ptr_q <= '0;
      sweep_ptr_q <= '0;
      seq_ptr_q   <= '0;
      done_ptr_q  <= '0;
    end else if (alloc || sweep_take || seq_start || block_done) begin
      if (alloc) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (sweep_take) sweep_ptr_q <= sweep_ptr_q + 1'b1;
      if (seq_start) seq_ptr_q <= seq_ptr_q + 1'b1;
      if (block_done) done_ptr_q <= done_ptr_q + 1'b1;
    end
  end

  // Load the rows of the last on-chip iteration into the free half. That
  // half is free while the sequencer is idle or in its last iteration and
  // no stored row is still in the lanes.
  assign in_half = !seq_half;
  assign in_open = seq_ready || (seq_last_iter && !lanes_busy_store && !(op_valid && !op.report));
  assign in_high = in_odd_q;
  assign in_take = (in_state_q == IN_LOAD) && on_off_valid && in_open && beat_room && !ctrl_all_halt;
  assign off_on_ready = in_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q   <= IN_IDLE;
      in_waiting_q <= 1'b0;
    end else if (clear) begin
      in_state_q   <= IN_IDLE;
      in_waiting_q <= 1'b0;
    end else begin
      unique case (in_state_q)
        IN_IDLE: if (alloc) in_state_q <= IN_SLOT;
        IN_SLOT: if (slot_valid) in_state_q <= IN_NEXT;
        IN_NEXT: in_state_q <= IN_LOAD;
        IN_LOAD: begin
          if (in_take && on_off_row.last) begin
            in_state_q <= IN_IDLE;
          end else if (in_take && (in_left_q == (DELAY_W + 1)'(1))) begin
            in_state_q <= IN_NEXT;
          end
        end
        default: in_state_q <= IN_IDLE;
      endcase
      if (in_take && on_off_row.last) begin
        in_waiting_q <= 1'b1;
      end else if (seq_start) begin
        in_waiting_q <= 1'b0;
      end
    end
  end

  // Walk the sub-bands of the input, one idle cycle at each boundary
  always_ff @(posedge clk) begin
    if (alloc) begin
      in_ctx_q <= alloc_ptr_q;
      in_sub_q <= SUB_W'(SUB_BASE[on_off_row.blk.pass][ONCHIP_LAST[on_off_row.blk.pass]]);
      in_odd_q <= 1'b1;
    end else if (in_state_q == IN_NEXT) begin
      in_left_q <= (DELAY_W + 1)'(SUB_ROW_COUNT[in_sub_q]);
      in_odd_q  <= !in_odd_q;
    end else if (in_take) begin
      in_left_q <= in_left_q - 1'b1;
      if (in_left_q == (DELAY_W + 1)'(1)) begin
        in_sub_q <= in_sub_q + 1'b1;
      end
    end
  end

  // Start a loaded block
  assign seq_start = seq_ready && ctx_used_q[seq_ptr_q] && ctx_loaded_q[seq_ptr_q] &&
      (seq_ptr_q != in_ctx_q || in_state_q == IN_IDLE) && !ctrl_all_halt;

  mfrb_fdmt_off_iter u_iter (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .start_valid(seq_start),
    .start_ctx  (seq_ptr_q),
    .start_pass (ctx_q[seq_ptr_q].blk.pass),
    .start_half (in_half),
    .start_ready(seq_ready),
    .last_iter  (seq_last_iter),
    .read_half  (seq_half),
    .op_valid   (op_valid),
    .op         (op),
    .op_ready   (op_ready)
  );

  // Keep room downstream for every operation in the lanes
  assign out_room = beat_room && (out_level < OUT_LEVEL_W'(OUT_DEPTH - PIPE_SLACK / 2)) &&
      !ctrl_all_halt;

  mfrb_fdmt_off_lanes u_lanes (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .op_valid   (op_valid),
    .op         (op),
    .op_ready   (op_ready),
    .out_room   (out_room),
    .rec_valid  (rec_valid),
    .rec        (rec),
    .rec_ready  (rec_ready),
    .buf_rd_en  (buf_rd_en),
    .buf_rd_half(buf_rd_half),
    .buf_rd_addr(buf_rd_addr),
    .buf_rd_data(buf_rd_data),
    .res_valid  (res_valid),
    .res        (res),
    .busy       (lanes_busy),
    .busy_store (lanes_busy_store),
    .held       (lanes_held)
  );

  // Store the rows for the next iteration, or the input rows
  always_comb begin
    buf_wr_en   = '0;
    buf_wr_addr = '0;
    buf_wr_data = '0;
    buf_wr_half = in_half;
    if (in_take) begin
      buf_wr_en[on_off_row.row[0]]   = 1'b1;
      buf_wr_addr[on_off_row.row[0]] = BANK_ADDR_W'(on_off_row.row >> 1);
      buf_wr_data[on_off_row.row[0]] = on_off_row.sample;
    end else if (res_valid && !res.report) begin
      buf_wr_half = !res.half;
      for (int l = 0; l < LANES; l++) begin
        if (res.valid[l]) begin
          buf_wr_en[res.out[l][0]]   = 1'b1;
          buf_wr_addr[res.out[l][0]] = BANK_ADDR_W'(res.out[l] >> 1);
          buf_wr_data[res.out[l][0]] = res.data[l];
        end
      end
    end
  end

  mfrb_fdmt_off_buf u_buf (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (buf_rd_en),
    .rd_half(buf_rd_half),
    .rd_addr(buf_rd_addr),
    .rd_data(buf_rd_data),
    .wr_en  (buf_wr_en),
    .wr_half(buf_wr_half),
    .wr_addr(buf_wr_addr),
    .wr_data(buf_wr_data)
  );

  // Encode the high rows for the ring of the next iteration
  always_comb begin
    enc_valid = 1'b0;
    enc_word  = '0;
    enc_meta  = '0;
    enc_scale = '0;
    if (in_take && in_high) begin
      enc_valid = 1'b1;
      enc_word[BLOCK_LEN-1:0] = on_off_row.sample;
      enc_meta.valid = 2'b01;
      enc_meta.ctx = in_ctx_q;
      enc_meta.iter = ITER_W'(ONCHIP_LAST[ctx_q[in_ctx_q].blk.pass] + 1);
      enc_meta.last = on_off_row.last;
      enc_scale = SCALE_W'(CODE_SCALE[ctx_q[in_ctx_q].blk.pass][enc_meta.iter]);
    end else if (res_valid && res.out_high) begin
      enc_valid = 1'b1;
      enc_word = res.data;
      enc_meta.valid = res.valid;
      enc_meta.ctx = res.ctx;
      enc_meta.iter = res.iter + 1'b1;
      enc_meta.last = res.iter_end;
      enc_scale = SCALE_W'(CODE_SCALE[res.pass][enc_meta.iter]);
    end
  end

  mfrb_fdmt_off_code #(
    .WORDS(WORDS)
  ) u_code (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (enc_valid),
    .in_scale (enc_scale),
    .in_word  (enc_word),
    .out_valid(enc_out_valid),
    .out_code (enc_code)
  );

  // Follow the rows through the three encoder stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_stage_q <= '0;
    end else if (clear) begin
      enc_stage_q <= '0;
    end else if (enc_valid || (enc_stage_q != '0)) begin
      enc_stage_q <= {enc_stage_q[1:0], enc_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enc_valid) begin
      enc_meta_q[0] <= enc_meta;
    end
    if (enc_stage_q[0]) begin
      enc_meta_q[1] <= enc_meta_q[0];
    end
    if (enc_stage_q[1]) begin
      enc_meta_q[2] <= enc_meta_q[1];
    end
  end

  // Pair the tiles into ring beats and write them
  mfrb_fdmt_off_write u_write (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .ctrl_all_halt  (ctrl_all_halt),
    .ctx            (ctx_q),
    .tile_valid     (enc_out_valid),
    .tile_meta      (enc_meta_q[2]),
    .tile_code      (enc_code),
    .off_mm_wr_valid(off_mm_wr_valid),
    .off_mm_wr_beat (off_mm_wr_beat),
    .mm_off_wr_ready(mm_off_wr_ready),
    .mm_off_wr_done (mm_off_wr_done),
    .code_valid     (code_valid),
    .code_data      (code_data),
    .code_ready     (code_ready),
    .room           (beat_room),
    .busy           (write_busy),
    .quiet          (write_quiet)
  );

  // Read the rings ahead of the lanes
  assign sweep_ctx_valid = ctx_used_q[sweep_ptr_q] && ctx_ready_q[sweep_ptr_q] &&
      !(slot_valid && in_ctx_q == sweep_ptr_q);
  assign sweep_take = sweep_ctx_valid && sweep_ctx_ready;

  mfrb_fdmt_off_ring u_ring (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .ctrl_all_halt  (ctrl_all_halt),
    .ctx_valid      (sweep_ctx_valid),
    .ctx            (ctx_q[sweep_ptr_q]),
    .ctx_ready      (sweep_ctx_ready),
    .loaded_pairs   (loaded_pairs),
    .pair_we        (pair_we),
    .pair_addr      (pair_addr),
    .pair_info      (pair_info),
    .swept_pairs    (swept_pairs),
    .off_mm_rd_valid(off_mm_rd_valid),
    .off_mm_rd_req  (off_mm_rd_req),
    .mm_off_rd_ready(mm_off_rd_ready),
    .run_valid      (run_valid),
    .run            (run),
    .run_ready      (run_ready),
    .busy           (ring_busy)
  );

  mfrb_fdmt_off_prefetch u_prefetch (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .pair_we        (pair_we),
    .pair_addr      (pair_addr),
    .pair_info      (pair_info),
    .swept_pairs    (swept_pairs),
    .run_valid      (run_valid),
    .run            (run),
    .run_ready      (run_ready),
    .mm_off_rd_valid(mm_off_rd_valid),
    .mm_off_rd_data (mm_off_rd_data),
    .code_valid     (code_valid),
    .code_data      (code_data),
    .code_ready     (code_ready),
    .rec_valid      (rec_valid),
    .rec            (rec),
    .rec_ready      (rec_ready),
    .loaded_pairs   (loaded_pairs),
    .busy           (prefetch_busy)
  );

  // Queue the reported rows two at a time, with the unified DM index
  always_comb begin
    out_in.ctx = res.ctx;
    out_in.block_end = res.block_end;
    out_in.valid = res.valid;
    out_in.data = res.data;
    for (int l = 0; l < LANES; l++) begin
      unique case (res.pass)
        2'd0: out_in.row[l] = ROW_W'(res.delay[l]);
        2'd1: out_in.row[l] = ROW_W'(res.delay[l]) + ROW_W'(NUM_DELAYS / 2);
        default: out_in.row[l] = ROW_W'(res.delay[l]) + ROW_W'(NUM_DELAYS);
      endcase
    end
  end

  mfrb_fdmt_off_fifo #(
    .WIDTH    ($bits(out_entry_t)),
    .DEPTH    (OUT_DEPTH),
    .PIPELINED(1'b1)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (res_valid && res.report),
    .in_ready (out_in_ready),
    .in_data  (out_in),
    .out_valid(out_head_valid),
    .out_ready(out_pop),
    .out_data (out_head),
    .level    (out_level)
  );

  // Send the rows of an entry one at a time
  assign fdmt_trl_valid = out_head_valid;
  assign fdmt_trl_row.blk = ctx_q[out_head.ctx].blk;
  assign fdmt_trl_row.row = out_head.row[out_lane_q];
  assign fdmt_trl_row.last = out_head.block_end && (out_lane_q || !out_head.valid[1]);
  assign fdmt_trl_row.sample = out_head.data[out_lane_q];
  assign out_take = fdmt_trl_valid && trl_fdmt_ready;
  assign out_pop = out_take && (out_lane_q || !out_head.valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane_q <= 1'b0;
    end else if (clear) begin
      out_lane_q <= 1'b0;
    end else if (out_take) begin
      out_lane_q <= !out_pop;
    end
  end

  // Count write completions. Every block marks the last beat of each ring
  // it writes, and completions return in write order, so the oldest block
  // owns the first marks.
  assign marks_needed = MARK_W'(NUM_ITERATIONS - ONCHIP_LAST[ctx_q[done_ptr_q].blk.pass]);
  assign block_done = ctx_used_q[done_ptr_q] && ctx_rows_done_q[done_ptr_q] &&
      (marks_q >= marks_needed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_q <= '0;
    end else if (clear) begin
      marks_q <= '0;
    end else if (mm_off_wr_done || block_done) begin
      marks_q <= marks_q + MARK_W'(mm_off_wr_done) - (block_done ? marks_needed : '0);
    end
  end

  assign off_sch_done_valid = block_done;
  assign off_sch_done_blk = ctx_q[done_ptr_q].blk;
  // Write errors are counted by the memory manager, and the queues fill
  // only against credits
  assign done_err_unused = mm_off_wr_done_err || out_in_ready;

  // Report idle with nothing in flight. Under halt nothing new enters the
  // lanes or the encoder, so once they are empty and no memory access is
  // open the engine stays idle, and a clear then drops the rest.
  assign off_ctrl_idle = ((ctx_used_q == '0) && !slot_busy && !ring_busy && !prefetch_busy &&
      !lanes_busy && !lanes_held && !op_valid && (enc_stage_q == '0) && !write_busy &&
      (in_state_q == IN_IDLE) && seq_ready) ||
      (ctrl_all_halt && !run_valid && !lanes_busy && (enc_stage_q == '0) && write_quiet);

endmodule
