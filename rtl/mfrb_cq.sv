// Candidate queue, rate limiter and trigger queue

module mfrb_cq
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_all_halt,
  input  logic                        ctrl_all_clear,
  input  logic                        clu_cq_cand_valid,
  input  rec_candidate_t              clu_cq_cand,
  input  clu_blk_t                    clu_cq_cand_blk,
  output logic                        cq_clu_cand_ready,
  input  logic                        clu_cq_trig_valid,
  input  cut_req_t                    clu_cq_trig,
  input  clu_blk_t                    clu_cq_trig_blk,
  output logic                        cq_clu_trig_ready,
  input  logic                        clu_cq_beam_clear,
  input  logic           [BEAM_W-1:0] clu_cq_clear_beam,
  output logic                        cq_dma_adm_valid,
  output cq_adm_req_t                 cq_dma_adm_req,
  output logic                        cq_dma_beam_clear,
  output logic           [BEAM_W-1:0] cq_dma_clear_beam,
  input  logic                        dma_cq_adm_valid,
  input  rec_trigger_t                dma_cq_adm_trigger,
  input  logic                        dma_cq_adm_busy,
  output logic                        cq_out_candidate_valid,
  output rec_candidate_t              cq_out_candidate,
  input  logic                        out_cq_candidate_ready,
  output logic                        cq_out_trigger_valid,
  output rec_trigger_t                cq_out_trigger,
  input  logic                        out_cq_trigger_ready,
  output logic                        cq_ctrl_candidate,
  output logic                        cq_ctrl_trigger,
  output logic                        cq_ctrl_cand_drop_rate,
  output logic                        cq_ctrl_cand_drop_full,
  output logic                        cq_ctrl_trig_drop_rate,
  output logic                        cq_ctrl_trig_drop_full,
  output logic                        cq_ctrl_idle
);

  localparam int unsigned CAND_W = $bits(rec_candidate_t);
  localparam int unsigned TRIG_W = $bits(rec_trigger_t);
  localparam int unsigned ADM_W = $bits(cq_adm_req_t);
  localparam int unsigned CAND_LEVEL_W = $clog2(CAND_DEPTH + 1);
  localparam int unsigned TRIG_LEVEL_W = $clog2(TRIG_DEPTH + 1);

  logic                           cand_pass;
  logic        [      CAND_W-1:0] cand_passed;
  logic                           cand_drop_rate;
  logic                           cand_clear_unused;
  logic        [      BEAM_W-1:0] cand_clear_beam_unused;
  logic                           cand_busy;
  logic                           cand_fifo_ready;
  logic                           cand_push;
  logic        [      CAND_W-1:0] cand_fifo_out;
  logic        [CAND_LEVEL_W-1:0] cand_level_unused;
  logic                           trig_pass;
  logic        [       ADM_W-1:0] trig_passed;
  logic                           trig_drop_rate;
  logic                           trig_busy;
  cq_adm_req_t                    trig_adm;
  logic                           trig_fifo_ready;
  logic                           trig_push;
  logic        [      TRIG_W-1:0] trig_fifo_out;
  logic        [TRIG_LEVEL_W-1:0] trig_level;
  logic                           halt_unused;
  logic                           trig_path_busy;
  logic                           cand_fifo_valid;
  logic                           cand_show;
  logic                           cand_shown_q;
  logic                           blk_unused;

  logic                           ready_q;
  logic                           cand_drop_full_q;
  logic                           trig_drop_full_q;
  logic                           cand_sent_q;
  logic                           trig_sent_q;

  // Take every record from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  assign cq_clu_cand_ready = ready_q;
  assign cq_clu_trig_ready = ready_q;

  // The output framing stops at record boundaries under halt, so the queues
  // hold their records until the clear.
  assign halt_unused = ctrl_all_halt;

  // Each limiter takes its own limit, and only admission needs the block end
  assign blk_unused = (clu_cq_cand_blk.trig_rate != '0) || (clu_cq_cand_blk.block_end != '0) ||
                      (clu_cq_trig_blk.cand_rate != '0);

  // Limit the candidates
  mfrb_cq_rate #(
    .PAYLOAD_W(CAND_W)
  ) u_cand_rate (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .in_valid      (clu_cq_cand_valid && ready_q),
    .in_beam       (clu_cq_cand.head.beam[BEAM_W-1:0]),
    .in_time       (clu_cq_cand.head.seq),
    .in_limit      (clu_cq_cand_blk.cand_rate),
    .in_window     (clu_cq_cand_blk.rate_window),
    .in_payload    (CAND_W'(clu_cq_cand)),
    .in_beam_clear (clu_cq_beam_clear && ready_q),
    .in_clear_beam (clu_cq_clear_beam),
    .out_pass      (cand_pass),
    .out_payload   (cand_passed),
    .out_drop      (cand_drop_rate),
    .out_beam_clear(cand_clear_unused),
    .out_clear_beam(cand_clear_beam_unused),
    .rate_busy     (cand_busy)
  );

  // Queue the candidates that pass, or drop on a full queue
  assign cand_push = cand_pass && cand_fifo_ready;

  mfrb_cq_fifo #(
    .WIDTH(CAND_W),
    .DEPTH(CAND_DEPTH)
  ) u_cand_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctrl_all_clear),
    .in_valid (cand_push),
    .in_ready (cand_fifo_ready),
    .in_data  (cand_passed),
    .out_valid(cand_fifo_valid),
    .out_ready(out_cq_candidate_ready && cand_show),
    .out_data (cand_fifo_out),
    .level    (cand_level_unused)
  );

  assign cq_out_candidate = rec_candidate_t'(cand_fifo_out);

  // Show a new candidate only while no trigger is on its way, so a trigger
  // always leaves ahead of the candidate of its cluster. The trigger path
  // through admission is longer than the candidate path.
  assign trig_path_busy = trig_busy || dma_cq_adm_busy || dma_cq_adm_valid || (trig_level != '0);
  assign cand_show = cand_fifo_valid && (cand_shown_q || !trig_path_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_shown_q <= 1'b0;
    end else if (ctrl_all_clear || cand_show != cand_shown_q || out_cq_candidate_ready) begin
      cand_shown_q <= cand_show && !out_cq_candidate_ready && !ctrl_all_clear;
    end
  end

  assign cq_out_candidate_valid = cand_show;

  // Limit the triggers
  mfrb_cq_rate #(
    .PAYLOAD_W(ADM_W)
  ) u_trig_rate (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .in_valid      (clu_cq_trig_valid && ready_q),
    .in_beam       (clu_cq_trig.beam),
    .in_time       (clu_cq_trig.peak_seq),
    .in_limit      (clu_cq_trig_blk.trig_rate),
    .in_window     (clu_cq_trig_blk.rate_window),
    .in_payload    (ADM_W'({clu_cq_trig, clu_cq_trig_blk.block_end})),
    .in_beam_clear (clu_cq_beam_clear && ready_q),
    .in_clear_beam (clu_cq_clear_beam),
    .out_pass      (trig_pass),
    .out_payload   (trig_passed),
    .out_drop      (trig_drop_rate),
    .out_beam_clear(cq_dma_beam_clear),
    .out_clear_beam(cq_dma_clear_beam),
    .rate_busy     (trig_busy)
  );

  // Offer the triggers that pass to admission
  assign trig_adm = cq_adm_req_t'(trig_passed);
  assign cq_dma_adm_valid = trig_pass;
  assign cq_dma_adm_req = trig_adm;

  // Queue the decided triggers, or drop on a full queue
  assign trig_push = dma_cq_adm_valid && trig_fifo_ready;

  mfrb_cq_fifo #(
    .WIDTH(TRIG_W),
    .DEPTH(TRIG_DEPTH)
  ) u_trig_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctrl_all_clear),
    .in_valid (trig_push),
    .in_ready (trig_fifo_ready),
    .in_data  (TRIG_W'(dma_cq_adm_trigger)),
    .out_valid(cq_out_trigger_valid),
    .out_ready(out_cq_trigger_ready),
    .out_data (trig_fifo_out),
    .level    (trig_level)
  );

  assign cq_out_trigger = rec_trigger_t'(trig_fifo_out);

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_drop_full_q <= 1'b0;
      trig_drop_full_q <= 1'b0;
      cand_sent_q <= 1'b0;
      trig_sent_q <= 1'b0;
    end else if (cand_pass || dma_cq_adm_valid || cq_out_candidate_valid ||
                 cq_out_trigger_valid || cand_drop_full_q || trig_drop_full_q || cand_sent_q ||
                 trig_sent_q) begin
      cand_drop_full_q <= cand_pass && !cand_fifo_ready;
      trig_drop_full_q <= dma_cq_adm_valid && !trig_fifo_ready;
      cand_sent_q <= cq_out_candidate_valid && out_cq_candidate_ready;
      trig_sent_q <= cq_out_trigger_valid && out_cq_trigger_ready;
    end
  end

  assign cq_ctrl_candidate = cand_sent_q;
  assign cq_ctrl_trigger = trig_sent_q;
  assign cq_ctrl_cand_drop_rate = cand_drop_rate;
  assign cq_ctrl_cand_drop_full = cand_drop_full_q;
  assign cq_ctrl_trig_drop_rate = trig_drop_rate;
  assign cq_ctrl_trig_drop_full = trig_drop_full_q;

  // Idle when no record is on its way into a queue. A trigger inside
  // admission counts as busy in the DMA's idle.
  assign cq_ctrl_idle = !cand_busy && !trig_busy && !cand_drop_full_q && !trig_drop_full_q;

endmodule
