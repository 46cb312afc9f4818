// FDMT subsystem

module mfrb_fdmt
  import mfrb_pkg::*;
(
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   ctrl_all_halt,
  input  logic                                                   ctrl_all_clear,
  input  cfg_commit_t                                            ctrl_all_commit,
  input  bank_info_t  [NUM_BANKS-1:0]                            ctrl_all_bank_info,
  input  mem_cfg_t                                               ctrl_all_mem_cfg,
  input  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0]            rw_all_ring_state,
  output logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest,
  output logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            rd_rw_oldest_valid,
  output logic                                                   rd_mm_rd_valid,
  output mm_rd_req_t                                             rd_mm_rd_req,
  input  logic                                                   mm_rd_rd_ready,
  input  logic                                                   mm_rd_rd_valid,
  input  mm_rd_data_t                                            mm_rd_rd_data,
  output logic                                                   off_mm_rd_valid,
  output mm_rd_req_t                                             off_mm_rd_req,
  input  logic                                                   mm_off_rd_ready,
  input  logic                                                   mm_off_rd_valid,
  input  mm_rd_data_t                                            mm_off_rd_data,
  output logic                                                   off_mm_wr_valid,
  output mm_wr_beat_t                                            off_mm_wr_beat,
  input  logic                                                   mm_off_wr_ready,
  input  logic                                                   mm_off_wr_done,
  input  logic                                                   mm_off_wr_done_err,
  output logic                                                   fdmt_trl_valid,
  output fdmt_row_t                                              fdmt_trl_row,
  input  logic                                                   trl_fdmt_ready,
  output logic                                                   fdmt_ctrl_block_start,
  output logic                                                   fdmt_ctrl_block_done,
  output fdmt_blk_t                                              fdmt_ctrl_block,
  output logic                                                   fdmt_clu_issue,
  output logic        [   BEAM_W-1:0]                            fdmt_clu_issue_beam,
  output logic                                                   fdmt_ctrl_oldest_valid,
  output logic        [    SEQ_W-1:0]                            fdmt_ctrl_oldest_seq,
  output logic                                                   fdmt_ctrl_idle
);

  // Scheduler to reader
  logic                       sch_rd_valid;
  fdmt_blk_t                  sch_rd_blk;
  logic                       rd_sch_ready;
  logic                       rd_sch_read_done;
  logic          [BEAM_W-1:0] rd_sch_read_beam;
  logic          [PASS_W-1:0] rd_sch_read_pass;

  // Reader to on-chip engine
  logic                       rd_on_valid;
  fdmt_in_beat_t              rd_on_beat;
  logic                       on_rd_ready;

  // On-chip to off-chip engine
  logic                       on_off_valid;
  fdmt_row_t                  on_off_row;
  logic                       off_on_ready;

  // Completions
  logic                       off_sch_done_valid;
  fdmt_blk_t                  off_sch_done_blk;

  // Status
  logic                       sch_ctrl_idle;
  logic                       rd_ctrl_idle;
  logic                       on_ctrl_idle;
  logic                       off_ctrl_idle;
  logic                       on_ctrl_block_busy;
  logic          [       3:0] on_ctrl_iteration;
  logic                       status_unused;

  mfrb_fdmt_sched u_sched (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_halt         (ctrl_all_halt),
    .ctrl_all_clear        (ctrl_all_clear),
    .ctrl_all_commit       (ctrl_all_commit),
    .ctrl_all_bank_info    (ctrl_all_bank_info),
    .rw_all_ring_state     (rw_all_ring_state),
    .rd_rw_oldest          (rd_rw_oldest),
    .rd_rw_oldest_valid    (rd_rw_oldest_valid),
    .sch_rd_valid          (sch_rd_valid),
    .sch_rd_blk            (sch_rd_blk),
    .rd_sch_ready          (rd_sch_ready),
    .rd_sch_read_done      (rd_sch_read_done),
    .rd_sch_read_beam      (rd_sch_read_beam),
    .rd_sch_read_pass      (rd_sch_read_pass),
    .off_sch_done_valid    (off_sch_done_valid),
    .off_sch_done_blk      (off_sch_done_blk),
    .fdmt_ctrl_block_start (fdmt_ctrl_block_start),
    .fdmt_ctrl_block_done  (fdmt_ctrl_block_done),
    .fdmt_ctrl_block       (fdmt_ctrl_block),
    .fdmt_clu_issue        (fdmt_clu_issue),
    .fdmt_clu_issue_beam   (fdmt_clu_issue_beam),
    .fdmt_ctrl_oldest_valid(fdmt_ctrl_oldest_valid),
    .fdmt_ctrl_oldest_seq  (fdmt_ctrl_oldest_seq),
    .sch_ctrl_idle         (sch_ctrl_idle)
  );

  mfrb_fdmt_reader u_reader (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_halt    (ctrl_all_halt),
    .ctrl_all_clear   (ctrl_all_clear),
    .ctrl_all_mem_cfg (ctrl_all_mem_cfg),
    .rw_all_ring_state(rw_all_ring_state),
    .sch_rd_valid     (sch_rd_valid),
    .sch_rd_blk       (sch_rd_blk),
    .rd_sch_ready     (rd_sch_ready),
    .rd_sch_read_done (rd_sch_read_done),
    .rd_sch_read_beam (rd_sch_read_beam),
    .rd_sch_read_pass (rd_sch_read_pass),
    .rd_mm_rd_valid   (rd_mm_rd_valid),
    .rd_mm_rd_req     (rd_mm_rd_req),
    .mm_rd_rd_ready   (mm_rd_rd_ready),
    .mm_rd_rd_valid   (mm_rd_rd_valid),
    .mm_rd_rd_data    (mm_rd_rd_data),
    .rd_on_valid      (rd_on_valid),
    .rd_on_beat       (rd_on_beat),
    .on_rd_ready      (on_rd_ready),
    .rd_ctrl_idle     (rd_ctrl_idle)
  );

  mfrb_fdmt_on u_on (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_all_clear    (ctrl_all_clear),
    .rd_on_valid       (rd_on_valid),
    .rd_on_beat        (rd_on_beat),
    .on_rd_ready       (on_rd_ready),
    .on_off_valid      (on_off_valid),
    .on_off_row        (on_off_row),
    .off_on_ready      (off_on_ready),
    .on_ctrl_block_busy(on_ctrl_block_busy),
    .on_ctrl_iteration (on_ctrl_iteration),
    .on_ctrl_idle      (on_ctrl_idle)
  );

  mfrb_fdmt_off u_off (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_off_fdmt_base(ctrl_all_mem_cfg.fdmt_base),
    .on_off_valid      (on_off_valid),
    .on_off_row        (on_off_row),
    .off_on_ready      (off_on_ready),
    .off_mm_rd_valid   (off_mm_rd_valid),
    .off_mm_rd_req     (off_mm_rd_req),
    .mm_off_rd_ready   (mm_off_rd_ready),
    .mm_off_rd_valid   (mm_off_rd_valid),
    .mm_off_rd_data    (mm_off_rd_data),
    .off_mm_wr_valid   (off_mm_wr_valid),
    .off_mm_wr_beat    (off_mm_wr_beat),
    .mm_off_wr_ready   (mm_off_wr_ready),
    .mm_off_wr_done    (mm_off_wr_done),
    .mm_off_wr_done_err(mm_off_wr_done_err),
    .fdmt_trl_valid    (fdmt_trl_valid),
    .fdmt_trl_row      (fdmt_trl_row),
    .trl_fdmt_ready    (trl_fdmt_ready),
    .off_sch_done_valid(off_sch_done_valid),
    .off_sch_done_blk  (off_sch_done_blk),
    .off_ctrl_idle     (off_ctrl_idle)
  );

  // Leave the engine progress flags to the testbench
  assign status_unused = on_ctrl_block_busy || (|on_ctrl_iteration);

  // Ignore the on-chip engine under halt, because it does no memory work and
  // may hold a block whose input will never be read
  assign fdmt_ctrl_idle = sch_ctrl_idle && rd_ctrl_idle && off_ctrl_idle &&
                          (on_ctrl_idle || ctrl_all_halt);

endmodule
