// Cut-out DMA

module mfrb_cutout
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic                                         ctrl_all_halt,
  input  logic                                         ctrl_all_clear,
  input  mem_cfg_t                                     ctrl_all_mem_cfg,
  input  ring_state_t  [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state,
  input  logic                                         cq_dma_adm_valid,
  input  cq_adm_req_t                                  cq_dma_adm_req,
  input  logic                                         cq_dma_beam_clear,
  input  logic         [   BEAM_W-1:0]                 cq_dma_clear_beam,
  output logic                                         dma_cq_adm_valid,
  output rec_trigger_t                                 dma_cq_adm_trigger,
  output logic                                         dma_cq_adm_busy,
  output logic                                         dma_mm_rd_valid,
  output mm_rd_req_t                                   dma_mm_rd_req,
  input  logic                                         mm_dma_rd_ready,
  input  logic                                         mm_dma_rd_valid,
  input  mm_rd_data_t                                  mm_dma_rd_data,
  output logic                                         dma_mm_wr_valid,
  output mm_wr_beat_t                                  dma_mm_wr_beat,
  input  logic                                         mm_dma_wr_ready,
  input  logic                                         mm_dma_wr_done,
  input  logic                                         mm_dma_wr_done_err,
  output logic                                         dma_out_cutout_valid,
  output rec_cutout_t                                  dma_out_cutout,
  input  logic                                         out_dma_cutout_ready,
  output logic         [NUM_BEAMS-1:0][     SEQ_W-1:0] dma_rw_oldest,
  output logic         [NUM_BEAMS-1:0]                 dma_rw_oldest_valid,
  output logic         [          7:0]                 dma_ctrl_fill,
  output logic                                         dma_ctrl_cutout_done,
  output logic                                         dma_ctrl_cutout_refused,
  output logic                                         dma_ctrl_cutout_incomplete,
  output logic                                         dma_ctrl_cutout_timeout,
  output logic                                         dma_ctrl_idle
);

  localparam int unsigned ENTRY_W = $bits(cut_entry_t);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(CUT_QUEUE_DEPTH + 1);

  logic        [      NUM_BEAMS-1:0][SEQ_W-1:0] ring_epoch;
  ring_state_t [      NUM_BEAMS-1:0]            ring_hist;
  logic        [      NUM_BEAMS-1:0]            ring_generation;
  logic                                         queue_push;
  cut_entry_t                                   queue_entry;
  logic                                         queue_in_ready;
  logic                                         queue_valid;
  logic        [        ENTRY_W-1:0]            queue_out;
  logic                                         queue_pop;
  logic        [  QUEUE_LEVEL_W-1:0]            queue_level;
  logic                                         adm_busy;
  logic                                         copy_oldest_valid;
  logic        [         BEAM_W-1:0]            copy_oldest_beam;
  logic        [          SEQ_W-1:0]            copy_oldest_seq;
  logic        [CUT_BUF_LEVEL_W-1:0]            copy_buf_reserved;
  logic                                         copy_incomplete;
  logic                                         copy_idle;
  logic                                         record_sent;
  logic                                         done_err_unused;
  logic                                         watch_unused;
  logic                                         mem_cfg_unused;

  logic                                         done_q;
  logic                                         incomplete_q;
  logic                                         timeout_q;
  logic        [      NUM_BEAMS-1:0][SEQ_W-1:0] oldest_q;
  logic        [      NUM_BEAMS-1:0]            oldest_valid_q;

  // A failed write response is counted by the memory manager, and the
  // completion status reports only an overtaken, cut short or timed-out copy.
  assign done_err_unused = mm_dma_wr_done_err;

  // The input rings, the FDMT rings and the plane belong to other units
  assign mem_cfg_unused = (ctrl_all_mem_cfg.p1_base != '0) || (ctrl_all_mem_cfg.p2_base != '0) ||
                          (ctrl_all_mem_cfg.fdmt_base != '0) || (ctrl_all_mem_cfg.plane_base != '0);

  // The queue level, its ready and the copy status are watched by the checker
  assign watch_unused = queue_in_ready || (queue_level != '0) || (copy_buf_reserved != '0) ||
                        copy_incomplete;

  // Take the pass-0 ring of every beam
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_ring
    assign ring_hist[beam] = rw_all_ring_state[beam][0];
    assign ring_epoch[beam] = rw_all_ring_state[beam][0].epoch;
    assign ring_generation[beam] = rw_all_ring_state[beam][0].generation;
  end

  // Decide each trigger's cut-out
  mfrb_cutout_adm u_adm (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (ctrl_all_clear),
    .ctrl_adm_slots     (ctrl_all_mem_cfg.cutout_slots),
    .ctrl_adm_release   (ctrl_all_mem_cfg.cutout_release),
    .ring_adm_epoch     (ring_epoch),
    .ring_adm_generation(ring_generation),
    .cq_adm_valid       (cq_dma_adm_valid),
    .cq_adm_req         (cq_dma_adm_req),
    .cq_adm_beam_clear  (cq_dma_beam_clear),
    .cq_adm_clear_beam  (cq_dma_clear_beam),
    .adm_cq_valid       (dma_cq_adm_valid),
    .adm_cq_trigger     (dma_cq_adm_trigger),
    .adm_queue_push     (queue_push),
    .adm_queue_entry    (queue_entry),
    .adm_ctrl_refused   (dma_ctrl_cutout_refused),
    .adm_ctrl_fill      (dma_ctrl_fill),
    .adm_busy           (adm_busy)
  );

  // Queue the admitted cut-outs
  // Every entry holds a slot, so the queue cannot overflow.
  mfrb_cq_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(CUT_QUEUE_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctrl_all_clear),
    .in_valid (queue_push),
    .in_ready (queue_in_ready),
    .in_data  (ENTRY_W'(queue_entry)),
    .out_valid(queue_valid),
    .out_ready(queue_pop),
    .out_data (queue_out),
    .level    (queue_level)
  );

  // Copy one cut-out at a time
  mfrb_cutout_copy u_copy (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_all_halt        (ctrl_all_halt),
    .ctrl_all_clear       (ctrl_all_clear),
    .ctrl_copy_hist_base  (ctrl_all_mem_cfg.hist_base),
    .ctrl_copy_cutout_base(ctrl_all_mem_cfg.cutout_base),
    .ctrl_copy_slot_size  (ctrl_all_mem_cfg.cutout_slot_size),
    .rw_copy_ring_state   (ring_hist),
    .adm_copy_push        (queue_push),
    .queue_copy_valid     (queue_valid),
    .queue_copy_entry     (cut_entry_t'(queue_out)),
    .copy_queue_ready     (queue_pop),
    .copy_mm_rd_valid     (dma_mm_rd_valid),
    .copy_mm_rd_req       (dma_mm_rd_req),
    .mm_copy_rd_ready     (mm_dma_rd_ready),
    .mm_copy_rd_valid     (mm_dma_rd_valid),
    .mm_copy_rd_data      (mm_dma_rd_data),
    .copy_mm_wr_valid     (dma_mm_wr_valid),
    .copy_mm_wr_beat      (dma_mm_wr_beat),
    .mm_copy_wr_ready     (mm_dma_wr_ready),
    .mm_copy_wr_done      (mm_dma_wr_done),
    .copy_out_valid       (dma_out_cutout_valid),
    .copy_out_record      (dma_out_cutout),
    .out_copy_ready       (out_dma_cutout_ready),
    .copy_oldest_valid    (copy_oldest_valid),
    .copy_oldest_beam     (copy_oldest_beam),
    .copy_oldest_seq      (copy_oldest_seq),
    .copy_buf_reserved    (copy_buf_reserved),
    .copy_incomplete      (copy_incomplete),
    .copy_idle            (copy_idle)
  );

  // Count completions as they are handed to the output framing
  assign record_sent = dma_out_cutout_valid && out_dma_cutout_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      incomplete_q <= 1'b0;
      timeout_q <= 1'b0;
    end else if (record_sent || done_q || incomplete_q || timeout_q) begin
      done_q <= record_sent && (dma_out_cutout.status == CUT_COMPLETE);
      incomplete_q <= record_sent && (dma_out_cutout.status == CUT_INCOMPLETE);
      timeout_q <= record_sent && (dma_out_cutout.status == CUT_TIMED_OUT);
    end
  end

  assign dma_ctrl_cutout_done = done_q;
  assign dma_ctrl_cutout_incomplete = incomplete_q;
  assign dma_ctrl_cutout_timeout = timeout_q;

  // Report the oldest pass-0 sample the copy still needs
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_oldest
    logic hit;

    assign hit = copy_oldest_valid && (copy_oldest_beam == BEAM_W'(beam));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        oldest_valid_q[beam] <= 1'b0;
      end else if (hit != oldest_valid_q[beam]) begin
        oldest_valid_q[beam] <= hit;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        oldest_q[beam] <= copy_oldest_seq;
      end
    end
  end

  assign dma_rw_oldest = oldest_q;
  assign dma_rw_oldest_valid = oldest_valid_q;

  assign dma_cq_adm_busy = adm_busy;
  assign dma_ctrl_idle = !adm_busy && copy_idle;

endmodule
