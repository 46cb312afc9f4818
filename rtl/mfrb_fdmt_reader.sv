// FDMT input block reader

module mfrb_fdmt_reader
  import mfrb_pkg::*;
#(
  parameter int unsigned BUF_BEATS     = 256,
  parameter int unsigned REQ_BEATS_MAX = 64,
  parameter int unsigned TRACK_DEPTH   = 8,
  parameter int unsigned DESC_DEPTH    = 4
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          ctrl_all_halt,
  input  logic                                          ctrl_all_clear,
  input  mem_cfg_t                                      ctrl_all_mem_cfg,
  input  ring_state_t   [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state,
  input  logic                                          sch_rd_valid,
  input  fdmt_blk_t                                     sch_rd_blk,
  output logic                                          rd_sch_ready,
  output logic                                          rd_sch_read_done,
  output logic          [   BEAM_W-1:0]                 rd_sch_read_beam,
  output logic          [   PASS_W-1:0]                 rd_sch_read_pass,
  output logic                                          rd_mm_rd_valid,
  output mm_rd_req_t                                    rd_mm_rd_req,
  input  logic                                          mm_rd_rd_ready,
  input  logic                                          mm_rd_rd_valid,
  input  mm_rd_data_t                                   mm_rd_rd_data,
  output logic                                          rd_on_valid,
  output fdmt_in_beat_t                                 rd_on_beat,
  input  logic                                          on_rd_ready,
  output logic                                          rd_ctrl_idle
);

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;
  localparam int unsigned BLOCK_SAMPLES = OVERLAP + BLOCK_LEN;
  localparam int unsigned COUNT_W = $clog2(BLOCK_SAMPLES + 1);
  localparam int unsigned SAMPLE_W = $bits(rd_on_beat.sample);
  localparam int unsigned SPEC_SHIFT = $clog2(SPEC_BEATS);
  localparam int unsigned SPEC_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1;
  localparam int unsigned REQ_SAMPLES = REQ_BEATS_MAX / SPEC_BEATS;
  localparam int unsigned CREDIT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned HIST_LOW_W = $clog2(HIST_DEPTH);
  localparam int unsigned DEC_LOW_W = $clog2(DEC_DEPTH);
  localparam int unsigned WRAP_W = HIST_LOW_W + 1;
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam logic [COUNT_W-1:0] TOTAL = COUNT_W'(BLOCK_SAMPLES);
  localparam logic [COUNT_W-1:0] REQ_LIMIT = COUNT_W'((REQ_SAMPLES < BLOCK_SAMPLES) ? REQ_SAMPLES : BLOCK_SAMPLES);
  localparam logic [SPEC_BEAT_W-1:0] LAST_BEAT = SPEC_BEAT_W'(SPEC_BEATS - 1);
  localparam logic [SAMPLE_W-1:0] LAST_SAMPLE = SAMPLE_W'(BLOCK_SAMPLES - 1);

  if ((1 << SPEC_SHIFT) != SPEC_BEATS) begin : g_spec_check
    $error("mfrb_fdmt_reader needs a power-of-two number of beats a spectrum");
  end

  if (REQ_SAMPLES < 1 || REQ_BEATS_MAX > (1 << MM_REQ_LEN_W) || BUF_BEATS < REQ_BEATS_MAX) begin : g_req_check
    $error("mfrb_fdmt_reader request size does not fit the buffer or the request port");
  end

  if (BLOCK_SAMPLES > (1 << SAMPLE_W)) begin : g_sample_check
    $error("mfrb_fdmt_reader block does not fit the sample field");
  end

  typedef enum logic [2:0] {
    RQ_IDLE,
    RQ_EPOCH,
    RQ_SKIP,
    RQ_SETUP,
    RQ_CALC,
    RQ_ISSUE
  } rq_state_e;

  // Block waiting to stream out, with its leading zero samples
  typedef struct packed {
    fdmt_blk_t blk;
    logic [COUNT_W-1:0] skip;
  } desc_t;

  // Sample index where a block's data ends, short of the block when its beam
  // restarted while it was being requested
  typedef struct packed {logic [COUNT_W-1:0] data_end;} tail_t;

  // Request waiting for its data
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0]  seq;
  } track_t;

  // Request register slices
  localparam int unsigned REQ_BITS = $bits(mm_rd_req_t) + $bits(track_t);
  localparam int unsigned LOAD_COPIES = 4;
  localparam int unsigned LOAD_SLICE = (REQ_BITS + LOAD_COPIES - 1) / LOAD_COPIES;
  localparam int unsigned LOAD_BITS = LOAD_COPIES * LOAD_SLICE;

  // Request engine
  logic                                   live_q;
  logic                                   flush_q;
  logic                                   flush_done;
  rq_state_e                              rq_state_q;
  fdmt_blk_t                              rq_blk_q;
  logic       [                SEQ_W-1:0] rq_epoch_q;
  logic                                   rq_generation_q;
  logic                                   rq_gone_q;
  logic                                   rq_ended_q;
  logic       [                SEQ_W-1:0] rq_window_q;
  logic       [              COUNT_W-1:0] rq_skip_q;
  logic       [                SEQ_W-1:0] rq_seq_q;
  logic       [              COUNT_W-1:0] rq_remaining_q;
  logic       [              COUNT_W-1:0] rq_chunk_q;
  logic       [           MEM_ADDR_W-1:0] rq_addr_q;
  logic                                   rq_accept;
  logic                                   rq_form;
  logic       [                SEQ_W-1:0] rq_lead;
  logic       [              COUNT_W-1:0] rq_skip;
  logic       [               WRAP_W-1:0] rq_to_wrap;
  logic       [              COUNT_W-1:0] rq_chunk;
  logic       [           MEM_ADDR_W-1:0] rq_offset;
  logic       [               PAGE_W-1:0] rq_base;
  logic       [             CREDIT_W-1:0] rq_chunk_beats;
  logic                                   rq_generation;
  logic                                   rq_restart;
  logic                                   rq_stale;
  logic                                   rq_truncate;
  logic                                   rq_finish;

  // Request register
  logic                                   req_valid_q;
  mm_rd_req_t                             req_q;
  track_t                                 req_track_q;
  logic                                   req_take;
  logic       [          LOAD_COPIES-1:0] req_empty_q;
  logic       [            LOAD_BITS-1:0] req_next;
  logic       [            LOAD_BITS-1:0] req_bits_q;

  // Buffer credits
  logic       [             CREDIT_W-1:0] credit_q;
  logic                                   credit_return;

  // Request tracker
  logic                                   track_push_ready;
  logic                                   track_valid;
  logic                                   flags_unused;
  track_t                                 track_head;
  logic                                   track_pop;
  logic                                   track_empty;
  logic                                   track_full_unused;
  logic       [$clog2(TRACK_DEPTH+1)-1:0] track_level_unused;

  // Return path
  logic                                   ret_first_q;
  logic       [                SEQ_W-1:0] ret_seq_q;
  logic       [          SPEC_BEAT_W-1:0] ret_beat_q;
  logic       [                SEQ_W-1:0] ret_seq;
  logic                                   ret_sample_end;
  logic                                   r1_valid_q;
  logic       [           AXI_DATA_W-1:0] r1_data_q;
  logic       [                SEQ_W-1:0] r1_seq_q;
  logic       [               BEAM_W-1:0] r1_beam_q;
  logic       [               PASS_W-1:0] r1_pass_q;
  logic                                   r2_valid_q;
  logic       [           AXI_DATA_W-1:0] r2_data_q;
  logic       [                SEQ_W-1:0] r2_seq_q;
  logic       [                SEQ_W-1:0] r2_valid_from_q;
  logic       [               PASS_W-1:0] r2_pass_q;
  logic                                   r3_valid_q;
  logic       [           AXI_DATA_W-1:0] r3_data_q;
  logic                                   r3_zero_q;
  logic                                   ret_err_unused;

  // Sample buffer
  logic                                   buf_in_ready;
  logic                                   buf_valid;
  logic       [           AXI_DATA_W-1:0] buf_data;
  logic                                   buf_pop;
  logic                                   buf_empty;
  logic                                   buf_full_unused;
  logic       [  $clog2(BUF_BEATS+1)-1:0] buf_level_unused;

  // Block descriptors
  logic                                   desc_push;
  logic                                   desc_in_ready;
  desc_t                                  desc_in;
  logic                                   desc_valid;
  desc_t                                  desc_head;
  logic                                   desc_pop;
  logic                                   desc_empty;
  logic                                   desc_full_unused;
  logic       [ $clog2(DESC_DEPTH+1)-1:0] desc_level_unused;

  // Block tails
  logic                                   tail_push;
  logic                                   tail_in_ready;
  tail_t                                  tail_in;
  logic                                   tail_valid;
  tail_t                                  tail_head;
  logic                                   tail_pop;
  logic                                   tail_empty;
  logic                                   tail_full_unused;
  logic       [ $clog2(DESC_DEPTH+1)-1:0] tail_level_unused;

  // Output stream
  logic       [             SAMPLE_W-1:0] out_sample_q;
  logic       [          SPEC_BEAT_W-1:0] out_beat_q;
  logic                                   out_lead;
  logic                                   out_data;
  logic                                   out_last;
  logic                                   out_fire;

  // Take a block while the request engine is free, never in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else if (!live_q) begin
      live_q <= 1'b1;
    end
  end

  assign rd_sch_ready = live_q && !flush_q && (rq_state_q == RQ_IDLE) && !ctrl_all_clear;

  // Empty every queue after a clear, as the queues have no clear of their own
  assign flush_done   = desc_empty && tail_empty && buf_empty && track_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if (ctrl_all_clear || (flush_q && flush_done)) begin
      flush_q <= ctrl_all_clear;
    end
  end
  assign rq_accept = sch_rd_valid && rd_sch_ready;

  // Count the leading samples before the epoch
  assign rq_lead   = pass_diff(rq_epoch_q, rq_window_q, rq_blk_q.pass);

  always_comb begin
    if (rq_lead[SEQ_W-1]) begin
      rq_skip = '0;
    end else if (rq_lead >= SEQ_W'(BLOCK_SAMPLES)) begin
      rq_skip = TOTAL;
    end else begin
      rq_skip = COUNT_W'(rq_lead);
    end
  end

  // Size the next request: the rest of the block, the ring or the largest request
  assign rq_to_wrap = (rq_blk_q.pass == '0) ?
      WRAP_W'(HIST_DEPTH) - WRAP_W'(rq_seq_q[HIST_LOW_W-1:0]) :
      WRAP_W'(DEC_DEPTH) - WRAP_W'(rq_seq_q[DEC_LOW_W-1:0]);

  always_comb begin
    rq_chunk = rq_remaining_q;
    if (WRAP_W'(rq_chunk) > rq_to_wrap) begin
      rq_chunk = COUNT_W'(rq_to_wrap);
    end
    if (rq_chunk > REQ_LIMIT) begin
      rq_chunk = REQ_LIMIT;
    end
  end

  // Locate the first sample in the beam's ring
  always_comb begin
    case (rq_blk_q.pass)
      PASS_W'(0): rq_base = ctrl_all_mem_cfg.hist_base;
      PASS_W'(1): rq_base = ctrl_all_mem_cfg.p1_base;
      default:    rq_base = ctrl_all_mem_cfg.p2_base;
    endcase
    if (rq_blk_q.pass == '0) begin
      rq_offset = MEM_ADDR_W'({rq_blk_q.beam, rq_seq_q[HIST_LOW_W-1:0]}) << SPEC_SHIFT;
    end else begin
      rq_offset = MEM_ADDR_W'({rq_blk_q.beam, rq_seq_q[DEC_LOW_W-1:0]}) << SPEC_SHIFT;
    end
  end

  // Reserve buffer room before the request goes out
  assign rq_chunk_beats = CREDIT_W'(rq_chunk_q) << SPEC_SHIFT;

  // Stop reading a block whose beam has restarted, because its samples are no
  // longer durable in the new epoch
  assign rq_generation = rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass].generation;
  assign rq_restart = rq_generation != rq_generation_q;
  assign rq_stale = rq_gone_q || rq_ended_q ||
                    (rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass].epoch != rq_epoch_q) ||
                    rq_restart;
  assign rq_truncate = (rq_state_q == RQ_ISSUE) && rq_stale;
  assign rq_form = (rq_state_q == RQ_ISSUE) && !rq_stale && !req_valid_q && track_push_ready &&
                   (credit_q >= rq_chunk_beats) && !ctrl_all_halt;
  assign rq_finish = rq_form && (rq_remaining_q == rq_chunk_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_state_q <= RQ_IDLE;
    end else if (ctrl_all_clear) begin
      rq_state_q <= RQ_IDLE;
    end else begin
      unique case (rq_state_q)
        RQ_IDLE: begin
          if (rq_accept) begin
            rq_state_q <= RQ_EPOCH;
          end
        end
        RQ_EPOCH: rq_state_q <= RQ_SKIP;
        RQ_SKIP:  rq_state_q <= RQ_SETUP;
        RQ_SETUP: begin
          if (desc_in_ready && tail_in_ready) begin
            rq_state_q <= (rq_skip_q == TOTAL) ? RQ_IDLE : RQ_CALC;
          end
        end
        RQ_CALC:  rq_state_q <= RQ_ISSUE;
        RQ_ISSUE: begin
          if (rq_truncate || rq_finish) begin
            rq_state_q <= RQ_IDLE;
          end else if (rq_form) begin
            rq_state_q <= RQ_CALC;
          end
        end
        default:  rq_state_q <= RQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_blk_q <= '0;
    end else if (rq_accept) begin
      rq_blk_q <= sch_rd_blk;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_epoch_q  <= '0;
      rq_gone_q <= 1'b0;
      rq_window_q <= '0;
    end else if (rq_state_q == RQ_EPOCH) begin
      // A block that waited in the hand-off while its beam restarted is no
      // longer durable in the epoch it now sees, so it is treated as stale
      rq_gone_q <= !rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass].started ||
                   pass_before(rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass].durable,
                               rq_blk_q.start + SEQ_W'(BLOCK_LEN), rq_blk_q.pass);
      rq_epoch_q  <= rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass].epoch;
      rq_window_q <= pass_wrap(rq_blk_q.start - SEQ_W'(OVERLAP), rq_blk_q.pass);
    end
  end

  // Follow the generation of the block's beam and pass from its epoch on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_generation_q <= 1'b0;
    end else if (rq_state_q != RQ_IDLE) begin
      rq_generation_q <= rq_generation;
    end
  end

  // Keep every restart seen since the epoch was taken
  // Compare the generation with its value one cycle earlier and not with the
  // copy taken at the epoch, because two restarts toggle it back. It toggles
  // at most once a cycle, so every restart is seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ended_q <= 1'b0;
    end else if (rq_state_q == RQ_EPOCH) begin
      rq_ended_q <= 1'b0;
    end else if (rq_restart && (rq_state_q != RQ_IDLE)) begin
      rq_ended_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_skip_q <= '0;
    end else if (rq_state_q == RQ_SKIP) begin
      rq_skip_q <= rq_skip;
    end
  end

  // Step through the samples that are read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_seq_q <= '0;
      rq_remaining_q <= '0;
    end else if (rq_state_q == RQ_SETUP) begin
      rq_seq_q <= pass_wrap(rq_window_q + SEQ_W'(rq_skip_q), rq_blk_q.pass);
      rq_remaining_q <= TOTAL - rq_skip_q;
    end else if (rq_form) begin
      rq_seq_q <= pass_wrap(rq_seq_q + SEQ_W'(rq_chunk_q), rq_blk_q.pass);
      rq_remaining_q <= rq_remaining_q - rq_chunk_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_chunk_q <= '0;
      rq_addr_q  <= '0;
    end else if (rq_state_q == RQ_CALC) begin
      rq_chunk_q <= rq_chunk;
      rq_addr_q  <= {rq_base, PAGE_SHIFT'(0)} + rq_offset;
    end
  end

  // Queue the block for the output as soon as its zeros are known
  assign desc_push = (rq_state_q == RQ_SETUP) && tail_in_ready;
  assign desc_in.blk = rq_blk_q;
  assign desc_in.skip = rq_skip_q;

  mfrb_fifo #(
    .WIDTH($bits(desc_t)),
    .DEPTH(DESC_DEPTH)
  ) u_desc (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (desc_push),
    .in_ready (desc_in_ready),
    .in_data  (desc_in),
    .out_valid(desc_valid),
    .out_ready(desc_pop),
    .out_data (desc_head),
    .level    (desc_level_unused),
    .full     (desc_full_unused),
    .empty    (desc_empty)
  );

  // Close the block once its last request is formed
  assign tail_push = (desc_push && desc_in_ready && (rq_skip_q == TOTAL)) || rq_truncate ||
                     rq_finish;
  assign tail_in.data_end = rq_truncate ? TOTAL - rq_remaining_q : TOTAL;

  mfrb_fifo #(
    .WIDTH($bits(tail_t)),
    .DEPTH(DESC_DEPTH)
  ) u_tail (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (tail_push),
    .in_ready (tail_in_ready),
    .in_data  (tail_in),
    .out_valid(tail_valid),
    .out_ready(tail_pop),
    .out_data (tail_head),
    .level    (tail_level_unused),
    .full     (tail_full_unused),
    .empty    (tail_empty)
  );

  // Hold the request until the memory manager takes it
  assign req_take = req_valid_q && mm_rd_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      req_valid_q <= 1'b0;
    end else if (rq_form || req_take) begin
      req_valid_q <= rq_form;
    end
  end

  // Keep copies of the empty flag, one per slice of the request register
  // Each copy is its own kept flop, because synthesis merges flops with equal
  // inputs and would put all four slices back on one flag.
  for (genvar copy = 0; copy < LOAD_COPIES; copy++) begin : g_req_empty
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_empty_q[copy] <= 1'b1;
      end else if (ctrl_all_clear) begin
        req_empty_q[copy] <= 1'b1;
      end else if (rq_form || req_take) begin
        req_empty_q[copy] <= !rq_form;
      end
    end
  end

  // Follow the request engine while empty
  // The slices load on their own empty copy rather than on rq_form, so the
  // ring-state select behind rq_form reaches only the valid flag.
  assign req_next = LOAD_BITS'({
    rq_addr_q,
    MM_REQ_LEN_W'(rq_chunk_beats - 1'b1),
    rq_blk_q.beam,
    rq_blk_q.pass,
    rq_seq_q
  });

  for (genvar copy = 0; copy < LOAD_COPIES; copy++) begin : g_req_slice
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_bits_q[copy*LOAD_SLICE+:LOAD_SLICE] <= '0;
      end else if (req_empty_q[copy]) begin
        req_bits_q[copy*LOAD_SLICE+:LOAD_SLICE] <= req_next[copy*LOAD_SLICE+:LOAD_SLICE];
      end
    end
  end

  assign {req_q, req_track_q} = req_bits_q[REQ_BITS-1:0];

  if (LOAD_BITS > REQ_BITS) begin : g_req_pad
    logic [LOAD_BITS-REQ_BITS-1:0] pad_unused;

    assign pad_unused = req_bits_q[LOAD_BITS-1:REQ_BITS];
  end

  assign rd_mm_rd_valid = req_valid_q;
  assign rd_mm_rd_req   = req_q;

  // Count free buffer beats
  assign credit_return  = buf_pop && !flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(BUF_BEATS);
    end else if (ctrl_all_clear) begin
      credit_q <= CREDIT_W'(BUF_BEATS);
    end else if (rq_form || credit_return) begin
      credit_q <= credit_q - (rq_form ? rq_chunk_beats : '0) + CREDIT_W'(credit_return);
    end
  end

  // Remember each accepted request until its last beat returns
  // A request is formed only into an empty register with tracker room, so
  // the push at acceptance always finds a free entry.
  mfrb_fifo #(
    .WIDTH($bits(track_t)),
    .DEPTH(TRACK_DEPTH)
  ) u_track (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (req_take),
    .in_ready (track_push_ready),
    .in_data  (req_track_q),
    .out_valid(track_valid),
    .out_ready(track_pop),
    .out_data (track_head),
    .level    (track_level_unused),
    .full     (track_full_unused),
    .empty    (track_empty)
  );

  // Number the returning beats
  assign track_pop = flush_q ? track_valid : (mm_rd_rd_valid && mm_rd_rd_data.last);
  assign ret_seq = ret_first_q ? track_head.seq : ret_seq_q;
  assign ret_sample_end = (ret_beat_q == LAST_BEAT);
  assign ret_err_unused = mm_rd_rd_data.err;

  // Leave the other regions and the flags that only the checker watches
  assign flags_unused = buf_in_ready || (|ctrl_all_mem_cfg.fdmt_base) ||
                        (|ctrl_all_mem_cfg.plane_base) || (|ctrl_all_mem_cfg.cutout_base) ||
                        (|ctrl_all_mem_cfg.cutout_slots) || (|ctrl_all_mem_cfg.cutout_slot_size) ||
                        (|ctrl_all_mem_cfg.cutout_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_first_q <= 1'b1;
      ret_seq_q   <= '0;
      ret_beat_q  <= '0;
    end else if (ctrl_all_clear) begin
      ret_first_q <= 1'b1;
      ret_beat_q  <= '0;
    end else if (mm_rd_rd_valid) begin
      ret_first_q <= mm_rd_rd_data.last;
      ret_seq_q   <= ret_sample_end ? pass_wrap(ret_seq + 1'b1, track_head.pass) : ret_seq;
      ret_beat_q  <= ret_sample_end ? '0 : ret_beat_q + 1'b1;
    end
  end

  // Check valid_from after the data has returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= mm_rd_rd_valid;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_data_q <= '0;
      r1_seq_q  <= '0;
      r1_beam_q <= '0;
      r1_pass_q <= '0;
    end else if (mm_rd_rd_valid) begin
      r1_data_q <= mm_rd_rd_data.data;
      r1_seq_q  <= ret_seq;
      r1_beam_q <= track_head.beam;
      r1_pass_q <= track_head.pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_data_q <= '0;
      r2_seq_q <= '0;
      r2_pass_q <= '0;
      r2_valid_from_q <= '0;
    end else if (r1_valid_q) begin
      r2_data_q <= r1_data_q;
      r2_seq_q <= r1_seq_q;
      r2_pass_q <= r1_pass_q;
      r2_valid_from_q <= rw_all_ring_state[r1_beam_q][r1_pass_q].valid_from;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_data_q <= '0;
      r3_zero_q <= 1'b0;
    end else if (r2_valid_q) begin
      r3_data_q <= r2_data_q;
      r3_zero_q <= pass_before(r2_seq_q, r2_valid_from_q, r2_pass_q);
    end
  end

  // Buffer the checked beats, zeros for overwritten samples
  mfrb_fifo_ram #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(BUF_BEATS)
  ) u_buf (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (r3_valid_q),
    .in_ready (buf_in_ready),
    .in_data  (r3_zero_q ? '0 : r3_data_q),
    .out_valid(buf_valid),
    .out_ready(buf_pop),
    .out_data (buf_data),
    .level    (buf_level_unused),
    .full     (buf_full_unused),
    .empty    (buf_empty)
  );

  // Stream the block: leading zeros, data, and zeros after a cut-short read
  assign out_lead = SAMPLE_W'(out_sample_q) < SAMPLE_W'(desc_head.skip);
  assign out_data = !out_lead && (!tail_valid || (SAMPLE_W'(out_sample_q) < SAMPLE_W'(tail_head.data_end)));
  assign out_last = (out_sample_q == LAST_SAMPLE) && (out_beat_q == LAST_BEAT);

  assign rd_on_valid = desc_valid && (!out_data || buf_valid) && !flush_q && !ctrl_all_clear;
  assign rd_on_beat.blk = desc_head.blk;
  assign rd_on_beat.sample = out_sample_q;
  assign rd_on_beat.last = out_last;
  assign rd_on_beat.data = out_data ? buf_data : '0;

  assign out_fire = rd_on_valid && on_rd_ready;
  assign buf_pop = flush_q ? buf_valid : (out_fire && out_data);
  assign desc_pop = flush_q ? desc_valid : (out_fire && out_last);
  assign tail_pop = flush_q ? tail_valid : (out_fire && out_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sample_q <= '0;
      out_beat_q   <= '0;
    end else if (ctrl_all_clear) begin
      out_sample_q <= '0;
      out_beat_q   <= '0;
    end else if (out_fire) begin
      if (out_beat_q == LAST_BEAT) begin
        out_beat_q   <= '0;
        out_sample_q <= out_last ? '0 : out_sample_q + 1'b1;
      end else begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  // Tell the scheduler when the block no longer needs the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sch_read_done <= 1'b0;
      rd_sch_read_beam <= '0;
      rd_sch_read_pass <= '0;
    end else begin
      rd_sch_read_done <= out_fire && out_last;
      if (out_fire && out_last) begin
        rd_sch_read_beam <= desc_head.blk.beam;
        rd_sch_read_pass <= desc_head.blk.pass;
      end
    end
  end

  // Report idle, and under halt once no read is outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ctrl_idle <= 1'b0;
    end else begin
      rd_ctrl_idle <= track_empty && !r1_valid_q && !r2_valid_q && !r3_valid_q &&
                      !mm_rd_rd_valid && !flush_q &&
                      (ctrl_all_halt ||
                       ((rq_state_q == RQ_IDLE) && !req_valid_q && desc_empty && buf_empty));
    end
  end

endmodule
