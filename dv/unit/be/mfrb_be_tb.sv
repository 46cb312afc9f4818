// Back-end testbench top

module mfrb_be_tb
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
  import mfrb_cq_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              tb_halt,
  input  logic                              tb_clear,
  input  logic                              tb_commit_valid,
  input  logic [    BANK_W-1:0]             tb_commit_bank,
  input  logic [NUM_PASSES-1:0]             tb_commit_pass_en,
  input  logic [          15:0]             tb_commit_trial_thresh,
  input  logic [          15:0]             tb_commit_trig_thresh,
  input  logic [          15:0]             tb_commit_time_link,
  input  logic [          11:0]             tb_commit_dm_link,
  input  logic [           3:0]             tb_commit_width_link,
  input  logic [          15:0]             tb_commit_max_window,
  input  logic [          15:0]             tb_commit_cand_rate,
  input  logic [          15:0]             tb_commit_trig_rate,
  input  logic [          15:0]             tb_commit_rate_window,
  input  logic [ NUM_BANKS-1:0]             tb_bank_valid,
  input  logic [ NUM_BANKS-1:0][BANK_W-1:0] tb_bank_rank,
  input  logic [ NUM_BANKS-1:0][ SEQ_W-1:0] tb_bank_eff,
  input  logic [    PAGE_W-1:0]             tb_hist_base,
  input  logic [    PAGE_W-1:0]             tb_plane_base,
  input  logic [    PAGE_W-1:0]             tb_cutout_base,
  input  logic [           8:0]             tb_cutout_slots,
  input  logic [          19:0]             tb_cutout_slot_size,
  input  logic [           7:0]             tb_cutout_release,
  input  logic [ NUM_BEAMS-1:0]             tb_ring_started,
  input  logic [ NUM_BEAMS-1:0]             tb_ring_generation,
  input  logic [ NUM_BEAMS-1:0][ SEQ_W-1:0] tb_ring_epoch,
  input  logic [ NUM_BEAMS-1:0][ SEQ_W-1:0] tb_ring_durable,
  input  logic [ NUM_BEAMS-1:0][ SEQ_W-1:0] tb_ring_valid_from,
  input  logic                              tb_issue_valid,
  input  logic [    BEAM_W-1:0]             tb_issue_beam,
  input  logic                              tb_row_valid,
  output logic                              tb_row_ready,
  input  logic [    BEAM_W-1:0]             tb_row_beam,
  input  logic [    PASS_W-1:0]             tb_row_pass,
  input  logic [     SEQ_W-1:0]             tb_row_start,
  input  logic                              tb_row_first,
  input  logic [           7:0]             tb_row_epoch_count,
  input  logic [    BANK_W-1:0]             tb_row_bank,
  input  logic [     ROW_W-1:0]             tb_row_index,
  input  logic                              tb_row_last,
  input  logic [AXI_DATA_W-1:0]             tb_row_data,
  input  logic                              tb_gap_valid,
  input  logic [    BEAM_W-1:0]             tb_gap_beam,
  input  logic [     SEQ_W-1:0]             tb_gap_seq,
  input  logic [     SEQ_W-1:0]             tb_gap_next,
  output logic                              tb_det_fire,
  output logic                              tb_det_block_end,
  output logic [    BEAM_W-1:0]             tb_det_beam,
  output logic [    PASS_W-1:0]             tb_det_pass,
  output logic [     SEQ_W-1:0]             tb_det_block_end_seq,
  output logic                              tb_det_first,
  output logic [      DM_W-1:0]             tb_det_dm,
  output logic [           3:0]             tb_det_width,
  output logic [     SEQ_W-1:0]             tb_det_time,
  output logic [          15:0]             tb_det_snr,
  output logic [          15:0]             tb_det_trig_thresh,
  output logic [          15:0]             tb_det_time_link,
  output logic [          15:0]             tb_det_cand_rate,
  output logic                              tb_ev_block_done,
  output logic                              tb_ev_evict,
  output logic                              tb_ev_late_drop,
  output logic                              tb_ev_candidate,
  output logic                              tb_ev_trigger,
  output logic                              tb_ev_cand_drop_rate,
  output logic                              tb_ev_cand_drop_full,
  output logic                              tb_ev_trig_drop_rate,
  output logic                              tb_ev_trig_drop_full,
  output logic                              tb_ev_cutout_done,
  output logic                              tb_ev_cutout_refused,
  output logic                              tb_ev_cutout_incomplete,
  output logic                              tb_ev_cutout_timeout,
  output logic                              tb_cutout_timeout_wired,
  output logic [           7:0]             tb_cutout_fill,
  output logic [ NUM_BEAMS-1:0]             tb_dma_oldest_valid,
  output logic [ NUM_BEAMS-1:0][ SEQ_W-1:0] tb_dma_oldest,
  output logic [           5:0]             tb_idle,
  output logic [OUT_DATA_W-1:0]             m_axis_tdata,
  output logic                              m_axis_tvalid,
  input  logic                              m_axis_tready,
  output logic                              m_axis_tlast,
  output logic [  AXI_ID_W-1:0]             m_axi_awid,
  output logic [AXI_ADDR_W-1:0]             m_axi_awaddr,
  output logic [ AXI_LEN_W-1:0]             m_axi_awlen,
  output logic [           2:0]             m_axi_awsize,
  output logic [           1:0]             m_axi_awburst,
  output logic                              m_axi_awvalid,
  input  logic                              m_axi_awready,
  output logic [AXI_DATA_W-1:0]             m_axi_wdata,
  output logic [AXI_STRB_W-1:0]             m_axi_wstrb,
  output logic                              m_axi_wlast,
  output logic                              m_axi_wvalid,
  input  logic                              m_axi_wready,
  input  logic [  AXI_ID_W-1:0]             m_axi_bid,
  input  logic [           1:0]             m_axi_bresp,
  input  logic                              m_axi_bvalid,
  output logic                              m_axi_bready,
  output logic [  AXI_ID_W-1:0]             m_axi_arid,
  output logic [AXI_ADDR_W-1:0]             m_axi_araddr,
  output logic [ AXI_LEN_W-1:0]             m_axi_arlen,
  output logic [           2:0]             m_axi_arsize,
  output logic [           1:0]             m_axi_arburst,
  output logic                              m_axi_arvalid,
  input  logic                              m_axi_arready,
  input  logic [  AXI_ID_W-1:0]             m_axi_rid,
  input  logic [AXI_DATA_W-1:0]             m_axi_rdata,
  input  logic [           1:0]             m_axi_rresp,
  input  logic                              m_axi_rlast,
  input  logic                              m_axi_rvalid,
  output logic                              m_axi_rready
);

  // Default memory-manager weights of the register map
  localparam logic [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] MM_WEIGHTS = 16'h1482;

  // Configuration commit and bank table
  cfg_set_t                    commit_set;
  cfg_commit_t                 ctrl_all_commit;
  bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info;
  mem_cfg_t                    ctrl_all_mem_cfg;

  always_comb begin
    commit_set                 = '0;
    commit_set.pass_en         = tb_commit_pass_en;
    commit_set.trial_thresh    = tb_commit_trial_thresh;
    commit_set.trig_thresh     = tb_commit_trig_thresh;
    commit_set.clus_time_link  = tb_commit_time_link;
    commit_set.clus_dm_link    = tb_commit_dm_link;
    commit_set.clus_width_link = tb_commit_width_link;
    commit_set.clus_max_window = tb_commit_max_window;
    commit_set.cand_rate       = tb_commit_cand_rate;
    commit_set.trig_rate       = tb_commit_trig_rate;
    commit_set.rate_window     = tb_commit_rate_window;
    ctrl_all_commit.valid      = tb_commit_valid;
    ctrl_all_commit.bank       = tb_commit_bank;
    ctrl_all_commit.set        = commit_set;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      ctrl_all_bank_info[bank].valid = tb_bank_valid[bank];
      ctrl_all_bank_info[bank].reset_loaded = 1'b0;
      ctrl_all_bank_info[bank].rank = tb_bank_rank[bank];
      ctrl_all_bank_info[bank].eff = tb_bank_eff[bank];
    end
    ctrl_all_mem_cfg                  = '0;
    ctrl_all_mem_cfg.hist_base        = tb_hist_base;
    ctrl_all_mem_cfg.plane_base       = tb_plane_base;
    ctrl_all_mem_cfg.cutout_base      = tb_cutout_base;
    ctrl_all_mem_cfg.cutout_slots     = tb_cutout_slots;
    ctrl_all_mem_cfg.cutout_slot_size = tb_cutout_slot_size;
    ctrl_all_mem_cfg.cutout_release   = tb_cutout_release;
  end

  // Pass-0 ring state, other passes idle
  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state;

  always_comb begin
    rw_all_ring_state = '0;
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      rw_all_ring_state[beam][0].started    = tb_ring_started[beam];
      rw_all_ring_state[beam][0].generation = tb_ring_generation[beam];
      rw_all_ring_state[beam][0].epoch      = tb_ring_epoch[beam];
      rw_all_ring_state[beam][0].durable    = tb_ring_durable[beam];
      rw_all_ring_state[beam][0].valid_from = tb_ring_valid_from[beam];
    end
  end

  // Reported rows
  fdmt_row_t fdmt_trl_row;

  always_comb begin
    fdmt_trl_row                 = '0;
    fdmt_trl_row.blk.beam        = tb_row_beam;
    fdmt_trl_row.blk.pass        = tb_row_pass;
    fdmt_trl_row.blk.start       = tb_row_start;
    fdmt_trl_row.blk.first       = tb_row_first;
    fdmt_trl_row.blk.epoch_count = EPOCH_COUNT_W'(tb_row_epoch_count);
    fdmt_trl_row.blk.bank        = tb_row_bank;
    fdmt_trl_row.row             = tb_row_index;
    fdmt_trl_row.last            = tb_row_last;
    fdmt_trl_row.sample          = tb_row_data;
  end

  // Memory-manager client ports
  logic        [MM_CLIENTS-1:0] cli_mm_rd_valid;
  mm_rd_req_t  [MM_CLIENTS-1:0] cli_mm_rd_req;
  logic        [MM_CLIENTS-1:0] mm_cli_rd_ready;
  logic        [MM_CLIENTS-1:0] mm_cli_rd_valid;
  mm_rd_data_t [MM_CLIENTS-1:0] mm_cli_rd_data;
  logic        [MM_CLIENTS-1:0] cli_mm_wr_valid;
  mm_wr_beat_t [MM_CLIENTS-1:0] cli_mm_wr_beat;
  logic        [MM_CLIENTS-1:0] mm_cli_wr_ready;
  logic        [MM_CLIENTS-1:0] mm_cli_wr_done;
  logic        [MM_CLIENTS-1:0] mm_cli_wr_done_err;
  mm_status_t                   mm_ctrl_status;
  logic                         mm_ctrl_rd_err;
  logic                         mm_ctrl_wr_err;

  logic                         trl_mm_rd_valid;
  mm_rd_req_t                   trl_mm_rd_req;
  logic                         trl_mm_wr_valid;
  mm_wr_beat_t                  trl_mm_wr_beat;
  logic                         dma_mm_rd_valid;
  mm_rd_req_t                   dma_mm_rd_req;
  logic                         dma_mm_wr_valid;
  mm_wr_beat_t                  dma_mm_wr_beat;

  // Tie off the front-end and FDMT clients
  always_comb begin
    cli_mm_rd_valid            = '0;
    cli_mm_rd_req              = '0;
    cli_mm_wr_valid            = '0;
    cli_mm_wr_beat             = '0;
    cli_mm_rd_valid[MM_TRIAL]  = trl_mm_rd_valid;
    cli_mm_rd_req[MM_TRIAL]    = trl_mm_rd_req;
    cli_mm_wr_valid[MM_TRIAL]  = trl_mm_wr_valid;
    cli_mm_wr_beat[MM_TRIAL]   = trl_mm_wr_beat;
    cli_mm_rd_valid[MM_CUTOUT] = dma_mm_rd_valid;
    cli_mm_rd_req[MM_CUTOUT]   = dma_mm_rd_req;
    cli_mm_wr_valid[MM_CUTOUT] = dma_mm_wr_valid;
    cli_mm_wr_beat[MM_CUTOUT]  = dma_mm_wr_beat;
  end

  // Trial unit
  logic trl_clu_valid;
  det_t trl_clu_det;
  logic clu_trl_ready;
  logic trl_ctrl_idle;
  logic trl_ctrl_block_done;

  mfrb_trial u_trial (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_halt      (tb_halt),
    .ctrl_all_clear     (tb_clear),
    .ctrl_all_commit    (ctrl_all_commit),
    .ctrl_all_bank_info (ctrl_all_bank_info),
    .ctrl_all_mem_cfg   (ctrl_all_mem_cfg),
    .rw_trl_gap_valid   (tb_gap_valid),
    .rw_trl_gap_beam    (tb_gap_beam),
    .rw_trl_gap_seq     (tb_gap_seq),
    .rw_trl_gap_next    (tb_gap_next),
    .fdmt_trl_valid     (tb_row_valid),
    .fdmt_trl_row       (fdmt_trl_row),
    .trl_fdmt_ready     (tb_row_ready),
    .trl_mm_rd_valid    (trl_mm_rd_valid),
    .trl_mm_rd_req      (trl_mm_rd_req),
    .mm_trl_rd_ready    (mm_cli_rd_ready[MM_TRIAL]),
    .mm_trl_rd_valid    (mm_cli_rd_valid[MM_TRIAL]),
    .mm_trl_rd_data     (mm_cli_rd_data[MM_TRIAL]),
    .trl_mm_wr_valid    (trl_mm_wr_valid),
    .trl_mm_wr_beat     (trl_mm_wr_beat),
    .mm_trl_wr_ready    (mm_cli_wr_ready[MM_TRIAL]),
    .mm_trl_wr_done     (mm_cli_wr_done[MM_TRIAL]),
    .mm_trl_wr_done_err (mm_cli_wr_done_err[MM_TRIAL]),
    .trl_clu_valid      (trl_clu_valid),
    .trl_clu_det        (trl_clu_det),
    .clu_trl_ready      (clu_trl_ready),
    .trl_ctrl_idle      (trl_ctrl_idle),
    .trl_ctrl_block_done(trl_ctrl_block_done)
  );

  // Cluster unit
  logic                        clu_cq_cand_valid;
  rec_candidate_t              clu_cq_cand;
  logic                        cq_clu_cand_ready;
  logic                        clu_cq_trig_valid;
  cut_req_t                    clu_cq_trig;
  logic                        cq_clu_trig_ready;
  clu_blk_t                    clu_cq_cand_blk;
  clu_blk_t                    clu_cq_trig_blk;
  logic                        clu_cq_beam_clear;
  logic           [BEAM_W-1:0] clu_cq_clear_beam;
  logic                        clu_ctrl_evict;
  logic                        clu_ctrl_late_drop;
  logic                        clu_ctrl_idle;

  mfrb_cluster u_cluster (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_halt      (tb_halt),
    .ctrl_all_clear     (tb_clear),
    .rw_clu_generation  (tb_ring_generation),
    .fdmt_clu_issue     (tb_issue_valid),
    .fdmt_clu_issue_beam(tb_issue_beam),
    .trl_clu_valid      (trl_clu_valid),
    .trl_clu_det        (trl_clu_det),
    .clu_trl_ready      (clu_trl_ready),
    .clu_cq_cand_valid  (clu_cq_cand_valid),
    .clu_cq_cand        (clu_cq_cand),
    .cq_clu_cand_ready  (cq_clu_cand_ready),
    .clu_cq_trig_valid  (clu_cq_trig_valid),
    .clu_cq_trig        (clu_cq_trig),
    .cq_clu_trig_ready  (cq_clu_trig_ready),
    .clu_cq_cand_blk    (clu_cq_cand_blk),
    .clu_cq_trig_blk    (clu_cq_trig_blk),
    .clu_cq_beam_clear  (clu_cq_beam_clear),
    .clu_cq_clear_beam  (clu_cq_clear_beam),
    .clu_ctrl_evict     (clu_ctrl_evict),
    .clu_ctrl_late_drop (clu_ctrl_late_drop),
    .clu_ctrl_idle      (clu_ctrl_idle)
  );

  // Candidate queue and cut-out DMA
  logic                        cq_dma_adm_valid;
  cq_adm_req_t                 cq_dma_adm_req;
  logic                        cq_dma_beam_clear;
  logic           [BEAM_W-1:0] cq_dma_clear_beam;
  logic                        dma_cq_adm_busy;
  logic                        dma_cq_adm_valid;
  rec_trigger_t                dma_cq_adm_trigger;
  logic                        cq_out_candidate_valid;
  rec_candidate_t              cq_out_candidate;
  logic                        out_cq_candidate_ready;
  logic                        cq_out_trigger_valid;
  rec_trigger_t                cq_out_trigger;
  logic                        out_cq_trigger_ready;
  logic                        dma_out_cutout_valid;
  rec_cutout_t                 dma_out_cutout;
  logic                        out_dma_cutout_ready;
  logic                        cq_ctrl_idle;
  logic                        dma_ctrl_idle;
  logic                        out_ctrl_idle;

  mfrb_cq u_cq (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_halt         (tb_halt),
    .ctrl_all_clear        (tb_clear),
    .clu_cq_cand_valid     (clu_cq_cand_valid),
    .clu_cq_cand           (clu_cq_cand),
    .clu_cq_cand_blk       (clu_cq_cand_blk),
    .cq_clu_cand_ready     (cq_clu_cand_ready),
    .clu_cq_trig_valid     (clu_cq_trig_valid),
    .clu_cq_trig           (clu_cq_trig),
    .clu_cq_trig_blk       (clu_cq_trig_blk),
    .cq_clu_trig_ready     (cq_clu_trig_ready),
    .clu_cq_beam_clear     (clu_cq_beam_clear),
    .clu_cq_clear_beam     (clu_cq_clear_beam),
    .cq_dma_adm_valid      (cq_dma_adm_valid),
    .cq_dma_adm_req        (cq_dma_adm_req),
    .cq_dma_beam_clear     (cq_dma_beam_clear),
    .cq_dma_clear_beam     (cq_dma_clear_beam),
    .dma_cq_adm_busy       (dma_cq_adm_busy),
    .dma_cq_adm_valid      (dma_cq_adm_valid),
    .dma_cq_adm_trigger    (dma_cq_adm_trigger),
    .cq_out_candidate_valid(cq_out_candidate_valid),
    .cq_out_candidate      (cq_out_candidate),
    .out_cq_candidate_ready(out_cq_candidate_ready),
    .cq_out_trigger_valid  (cq_out_trigger_valid),
    .cq_out_trigger        (cq_out_trigger),
    .out_cq_trigger_ready  (out_cq_trigger_ready),
    .cq_ctrl_candidate     (tb_ev_candidate),
    .cq_ctrl_trigger       (tb_ev_trigger),
    .cq_ctrl_cand_drop_rate(tb_ev_cand_drop_rate),
    .cq_ctrl_cand_drop_full(tb_ev_cand_drop_full),
    .cq_ctrl_trig_drop_rate(tb_ev_trig_drop_rate),
    .cq_ctrl_trig_drop_full(tb_ev_trig_drop_full),
    .cq_ctrl_idle          (cq_ctrl_idle)
  );

  mfrb_cutout u_cutout (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_all_halt             (tb_halt),
    .ctrl_all_clear            (tb_clear),
    .ctrl_all_mem_cfg          (ctrl_all_mem_cfg),
    .rw_all_ring_state         (rw_all_ring_state),
    .cq_dma_adm_valid          (cq_dma_adm_valid),
    .cq_dma_adm_req            (cq_dma_adm_req),
    .cq_dma_beam_clear         (cq_dma_beam_clear),
    .cq_dma_clear_beam         (cq_dma_clear_beam),
    .dma_cq_adm_busy           (dma_cq_adm_busy),
    .dma_cq_adm_valid          (dma_cq_adm_valid),
    .dma_cq_adm_trigger        (dma_cq_adm_trigger),
    .dma_mm_rd_valid           (dma_mm_rd_valid),
    .dma_mm_rd_req             (dma_mm_rd_req),
    .mm_dma_rd_ready           (mm_cli_rd_ready[MM_CUTOUT]),
    .mm_dma_rd_valid           (mm_cli_rd_valid[MM_CUTOUT]),
    .mm_dma_rd_data            (mm_cli_rd_data[MM_CUTOUT]),
    .dma_mm_wr_valid           (dma_mm_wr_valid),
    .dma_mm_wr_beat            (dma_mm_wr_beat),
    .mm_dma_wr_ready           (mm_cli_wr_ready[MM_CUTOUT]),
    .mm_dma_wr_done            (mm_cli_wr_done[MM_CUTOUT]),
    .mm_dma_wr_done_err        (mm_cli_wr_done_err[MM_CUTOUT]),
    .dma_out_cutout_valid      (dma_out_cutout_valid),
    .dma_out_cutout            (dma_out_cutout),
    .out_dma_cutout_ready      (out_dma_cutout_ready),
    .dma_rw_oldest             (tb_dma_oldest),
    .dma_rw_oldest_valid       (tb_dma_oldest_valid),
    .dma_ctrl_fill             (tb_cutout_fill),
    .dma_ctrl_cutout_done      (tb_ev_cutout_done),
    .dma_ctrl_cutout_refused   (tb_ev_cutout_refused),
    .dma_ctrl_cutout_incomplete(tb_ev_cutout_incomplete),
`ifdef MFRB_BE_TB_CUTOUT_TIMEOUT
    .dma_ctrl_cutout_timeout   (tb_ev_cutout_timeout),
`endif
    .dma_ctrl_idle             (dma_ctrl_idle)
  );

  // Wire the timeout event once the cut-out unit has one
`ifdef MFRB_BE_TB_CUTOUT_TIMEOUT
  assign tb_cutout_timeout_wired = 1'b1;
`else
  assign tb_ev_cutout_timeout    = 1'b0;
  assign tb_cutout_timeout_wired = 1'b0;
`endif

  // Output framing, no resync records
  rec_resync_t no_resync;
  logic        out_ing_resync_ready;

  assign no_resync = '0;

  mfrb_out u_out (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_halt         (tb_halt),
    .ctrl_all_clear        (tb_clear),
    .cq_out_trigger_valid  (cq_out_trigger_valid),
    .cq_out_trigger        (cq_out_trigger),
    .out_cq_trigger_ready  (out_cq_trigger_ready),
    .dma_out_cutout_valid  (dma_out_cutout_valid),
    .dma_out_cutout        (dma_out_cutout),
    .out_dma_cutout_ready  (out_dma_cutout_ready),
    .ing_out_resync_valid  (1'b0),
    .ing_out_resync        (no_resync),
    .out_ing_resync_ready  (out_ing_resync_ready),
    .cq_out_candidate_valid(cq_out_candidate_valid),
    .cq_out_candidate      (cq_out_candidate),
    .out_cq_candidate_ready(out_cq_candidate_ready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tlast          (m_axis_tlast),
    .out_ctrl_idle         (out_ctrl_idle)
  );

  // Memory manager
  mfrb_mm u_mm (
    .clk               (clk),
    .rst_n             (rst_n),
    .cli_mm_rd_valid   (cli_mm_rd_valid),
    .cli_mm_rd_req     (cli_mm_rd_req),
    .mm_cli_rd_ready   (mm_cli_rd_ready),
    .mm_cli_rd_valid   (mm_cli_rd_valid),
    .mm_cli_rd_data    (mm_cli_rd_data),
    .cli_mm_wr_valid   (cli_mm_wr_valid),
    .cli_mm_wr_beat    (cli_mm_wr_beat),
    .mm_cli_wr_ready   (mm_cli_wr_ready),
    .mm_cli_wr_done    (mm_cli_wr_done),
    .mm_cli_wr_done_err(mm_cli_wr_done_err),
    .ctrl_mm_weight    (MM_WEIGHTS),
    .rw_mm_wr_fill     (1'b0),
    .ctrl_all_halt     (tb_halt),
    .mm_ctrl_status    (mm_ctrl_status),
    .mm_ctrl_rd_err    (mm_ctrl_rd_err),
    .mm_ctrl_wr_err    (mm_ctrl_wr_err),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awburst     (m_axi_awburst),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arburst     (m_axi_arburst),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rdata       (m_axi_rdata),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready)
  );

  // Observe the detection stream
  assign tb_det_fire = trl_clu_valid && clu_trl_ready;
  assign tb_det_block_end = trl_clu_det.block_end;
  assign tb_det_beam = trl_clu_det.beam;
  assign tb_det_pass = trl_clu_det.pass;
  assign tb_det_block_end_seq = trl_clu_det.block_end_seq;
  assign tb_det_first = trl_clu_det.first;
  assign tb_det_dm = trl_clu_det.dm;
  assign tb_det_width = trl_clu_det.width;
  assign tb_det_time = trl_clu_det.time_seq;
  assign tb_det_snr = trl_clu_det.snr;
  assign tb_det_trig_thresh = trl_clu_det.trig_thresh;
  assign tb_det_time_link = trl_clu_det.cfg.clus_time_link;
  assign tb_det_cand_rate = trl_clu_det.cfg.cand_rate;

  // Events and idle flags
  assign tb_ev_block_done = trl_ctrl_block_done;
  assign tb_ev_evict = clu_ctrl_evict;
  assign tb_ev_late_drop = clu_ctrl_late_drop;
  assign tb_idle = {
    mm_ctrl_status.idle, out_ctrl_idle, dma_ctrl_idle, cq_ctrl_idle, clu_ctrl_idle, trl_ctrl_idle
  };

endmodule
