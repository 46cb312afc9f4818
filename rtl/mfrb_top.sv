// Transient search engine top level

module mfrb_top
  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Spectra in
  input  logic [IN_DATA_W-1:0] s_axis_tdata,
  input  logic                 s_axis_tvalid,
  output logic                 s_axis_tready,
  input  logic                 s_axis_tlast,

  // Memory manager port
  output logic [  AXI_ID_W-1:0] m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [ AXI_LEN_W-1:0] m_axi_awlen,
  output logic [           2:0] m_axi_awsize,
  output logic [           1:0] m_axi_awburst,
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  input  logic [  AXI_ID_W-1:0] m_axi_bid,
  input  logic [           1:0] m_axi_bresp,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  output logic [  AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [ AXI_LEN_W-1:0] m_axi_arlen,
  output logic [           2:0] m_axi_arsize,
  output logic [           1:0] m_axi_arburst,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  input  logic [  AXI_ID_W-1:0] m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [           1:0] m_axi_rresp,
  input  logic                  m_axi_rlast,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,

  // Records out
  output logic [OUT_DATA_W-1:0] m_axis_tdata,
  output logic                  m_axis_tvalid,
  input  logic                  m_axis_tready,
  output logic                  m_axis_tlast,

  // Registers
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [REG_ADDR_W-1:0] paddr,
  input  logic [          31:0] pwdata,
  input  logic [           3:0] pstrb,
  input  logic [           2:0] pprot,
  output logic [          31:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq
);

  logic rst_sync_n;

  // Control broadcasts
  logic ctrl_all_halt;
  logic ctrl_all_clear;
  cfg_commit_t ctrl_all_commit;
  bank_info_t [NUM_BANKS-1:0] ctrl_all_bank_info;
  mem_cfg_t ctrl_all_mem_cfg;

  // Ingest
  logic ctrl_ing_enable;
  logic [GAP_W-1:0] ctrl_ing_lag_limit;
  logic ctrl_ing_commit_hold;
  logic ing_ctrl_commit_ack;
  logic [SEQ_W-1:0] ing_ctrl_newest_seq;
  logic ing_ctrl_newest_valid;
  logic [NUM_BEAMS-1:0] ing_ctrl_started;
  logic [NUM_BEAMS-1:0] ing_ctrl_lost;
  ing_event_t ing_ctrl_event;
  logic [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_level;
  logic [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_hwm;
  logic ctrl_ing_hwm_clear;
  logic [7:0] ctrl_ing_beam_sel;
  logic [SEQ_W-1:0] ing_ctrl_beam_exp;
  logic ing_ctrl_beam_started;
  logic ing_ctrl_beam_lost;
  logic ing_ctrl_beam_held;
  logic ing_ctrl_idle;
  logic ing_rfi_valid;
  ing_item_t ing_rfi_item;
  logic rfi_ing_ready;
  logic ing_out_resync_valid;
  rec_resync_t ing_out_resync;
  logic out_ing_resync_ready;

  // Front end
  logic [31:0] ctrl_rfi_seed;
  logic rfi_nrm_valid;
  rfi_beat_t rfi_nrm_beat;
  logic nrm_rfi_ready;
  logic rfi_ctrl_idle;
  logic nrm_inj_valid;
  nrm_beat_t nrm_inj_beat;
  logic inj_nrm_ready;
  logic nrm_ctrl_idle;
  logic inj_dec_valid;
  nrm_beat_t inj_dec_beat;
  logic dec_inj_ready;
  logic inj_ctrl_idle;
  logic [NUM_PASSES-1:0] dec_rw_valid;
  dec_beat_t [NUM_PASSES-1:0] dec_rw_beat;
  logic [NUM_PASSES-1:0] rw_dec_ready;
  logic dec_ctrl_idle;
  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] rd_rw_oldest_valid;
  logic rw_ctrl_overrun;
  logic rw_trl_gap_valid;
  logic [BEAM_W-1:0] rw_trl_gap_beam;
  logic [SEQ_W-1:0] rw_trl_gap_seq;
  logic [SEQ_W-1:0] rw_trl_gap_next;
  logic rw_mm_wr_fill;
  logic rw_ctrl_idle;

  // Memory manager clients
  logic [MM_CLIENTS-1:0] cli_mm_rd_valid;
  mm_rd_req_t [MM_CLIENTS-1:0] cli_mm_rd_req;
  logic [MM_CLIENTS-1:0] mm_cli_rd_ready;
  logic [MM_CLIENTS-1:0] mm_cli_rd_valid;
  mm_rd_data_t [MM_CLIENTS-1:0] mm_cli_rd_data;
  logic [MM_CLIENTS-1:0] cli_mm_wr_valid;
  mm_wr_beat_t [MM_CLIENTS-1:0] cli_mm_wr_beat;
  logic [MM_CLIENTS-1:0] mm_cli_wr_ready;
  logic [MM_CLIENTS-1:0] mm_cli_wr_done;
  logic [MM_CLIENTS-1:0] mm_cli_wr_done_err;
  logic [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] ctrl_mm_weight;
  mm_status_t mm_ctrl_status;
  logic mm_ctrl_rd_err;
  logic mm_ctrl_wr_err;

  // Dedispersion
  logic fdmt_trl_valid;
  fdmt_row_t fdmt_trl_row;
  logic trl_fdmt_ready;
  logic fdmt_ctrl_block_start;
  logic fdmt_ctrl_block_done;
  fdmt_blk_t fdmt_ctrl_block;
  logic fdmt_ctrl_oldest_valid;
  logic [SEQ_W-1:0] fdmt_ctrl_oldest_seq;
  logic fdmt_ctrl_idle;

  // Trial unit
  logic trl_clu_valid;
  det_t trl_clu_det;
  logic clu_trl_ready;
  logic trl_ctrl_idle;
  logic trl_ctrl_block_done;

  // Clustering
  logic [NUM_BEAMS-1:0] rw_clu_generation;
  logic fdmt_clu_issue;
  logic [BEAM_W-1:0] fdmt_clu_issue_beam;
  logic clu_cq_cand_valid;
  rec_candidate_t clu_cq_cand;
  logic cq_clu_cand_ready;
  logic clu_cq_trig_valid;
  cut_req_t clu_cq_trig;
  logic cq_clu_trig_ready;
  clu_blk_t clu_cq_cand_blk;
  clu_blk_t clu_cq_trig_blk;
  logic clu_cq_beam_clear;
  logic [BEAM_W-1:0] clu_cq_clear_beam;
  logic clu_ctrl_evict;
  logic clu_ctrl_late_drop;
  logic clu_ctrl_idle;

  // Candidate queue and cut-out DMA
  logic cq_dma_adm_valid;
  mfrb_cq_pkg::cq_adm_req_t cq_dma_adm_req;
  logic cq_dma_beam_clear;
  logic [BEAM_W-1:0] cq_dma_clear_beam;
  logic dma_cq_adm_valid;
  rec_trigger_t dma_cq_adm_trigger;
  logic dma_cq_adm_busy;
  logic cq_ctrl_candidate;
  logic cq_ctrl_trigger;
  logic cq_ctrl_cand_drop_rate;
  logic cq_ctrl_cand_drop_full;
  logic cq_ctrl_trig_drop_rate;
  logic cq_ctrl_trig_drop_full;
  logic cq_ctrl_idle;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] dma_rw_oldest;
  logic [NUM_BEAMS-1:0] dma_rw_oldest_valid;
  logic dma_ctrl_cutout_done;
  logic dma_ctrl_cutout_refused;
  logic dma_ctrl_cutout_incomplete;
  logic dma_ctrl_cutout_timeout;
  logic dma_ctrl_idle;

  // Readers of the input rings
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] sch_rw_oldest;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] sch_rw_oldest_valid;
  logic [NUM_BEAMS-1:0] dma_older_q;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] dma_oldest_q;

  // Back end
  be_event_t be_ctrl_event;
  logic be_ctrl_oldest_valid;
  logic [SEQ_W-1:0] be_ctrl_oldest_seq;
  logic be_ctrl_idle;
  logic [7:0] dma_ctrl_fill;
  logic cq_out_trigger_valid;
  rec_trigger_t cq_out_trigger;
  logic out_cq_trigger_ready;
  logic dma_out_cutout_valid;
  rec_cutout_t dma_out_cutout;
  logic out_dma_cutout_ready;
  logic cq_out_candidate_valid;
  rec_candidate_t cq_out_candidate;
  logic out_cq_candidate_ready;
  logic out_ctrl_idle;

  // Synchronize the hard reset
  mfrb_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // Control
  mfrb_ctrl u_ctrl (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .s_axis_tvalid        (s_axis_tvalid),
    .s_axis_tready        (s_axis_tready),
    .s_axis_tlast         (s_axis_tlast),
    .m_axis_tvalid        (m_axis_tvalid),
    .m_axis_tready        (m_axis_tready),
    .m_axis_tlast         (m_axis_tlast),
    .ctrl_all_halt        (ctrl_all_halt),
    .ctrl_all_clear       (ctrl_all_clear),
    .ctrl_all_commit      (ctrl_all_commit),
    .ctrl_all_bank_info   (ctrl_all_bank_info),
    .ctrl_all_mem_cfg     (ctrl_all_mem_cfg),
    .ctrl_ing_enable      (ctrl_ing_enable),
    .ctrl_ing_lag_limit   (ctrl_ing_lag_limit),
    .ctrl_ing_commit_hold (ctrl_ing_commit_hold),
    .ing_ctrl_commit_ack  (ing_ctrl_commit_ack),
    .ing_ctrl_newest_seq  (ing_ctrl_newest_seq),
    .ing_ctrl_newest_valid(ing_ctrl_newest_valid),
    .ing_ctrl_started     (ing_ctrl_started),
    .ing_ctrl_lost        (ing_ctrl_lost),
    .ing_ctrl_event       (ing_ctrl_event),
    .ing_ctrl_fifo_level  (ing_ctrl_fifo_level),
    .ing_ctrl_fifo_hwm    (ing_ctrl_fifo_hwm),
    .ctrl_ing_hwm_clear   (ctrl_ing_hwm_clear),
    .ctrl_ing_beam_sel    (ctrl_ing_beam_sel),
    .ing_ctrl_beam_exp    (ing_ctrl_beam_exp),
    .ing_ctrl_beam_started(ing_ctrl_beam_started),
    .ing_ctrl_beam_lost   (ing_ctrl_beam_lost),
    .ing_ctrl_beam_held   (ing_ctrl_beam_held),
    .ing_ctrl_idle        (ing_ctrl_idle),
    .ctrl_rfi_seed        (ctrl_rfi_seed),
    .rfi_ctrl_idle        (rfi_ctrl_idle),
    .nrm_ctrl_idle        (nrm_ctrl_idle),
    .inj_ctrl_idle        (inj_ctrl_idle),
    .dec_ctrl_idle        (dec_ctrl_idle),
    .rw_ctrl_idle         (rw_ctrl_idle),
    .rw_ctrl_overrun      (rw_ctrl_overrun),
    .rw_all_ring_state    (rw_all_ring_state),
    .ctrl_mm_weight       (ctrl_mm_weight),
    .mm_ctrl_status       (mm_ctrl_status),
    .mm_ctrl_rd_err       (mm_ctrl_rd_err),
    .mm_ctrl_wr_err       (mm_ctrl_wr_err),
    .be_ctrl_event        (be_ctrl_event),
    .be_ctrl_oldest_valid (be_ctrl_oldest_valid),
    .be_ctrl_oldest_seq   (be_ctrl_oldest_seq),
    .be_ctrl_idle         (be_ctrl_idle),
    .out_ctrl_idle        (out_ctrl_idle),
    .dma_ctrl_fill        (dma_ctrl_fill)
  );

  // Ingest
  mfrb_ingest u_ingest (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .s_axis_tdata         (s_axis_tdata),
    .s_axis_tvalid        (s_axis_tvalid),
    .s_axis_tready        (s_axis_tready),
    .s_axis_tlast         (s_axis_tlast),
    .ctrl_all_halt        (ctrl_all_halt),
    .ctrl_all_clear       (ctrl_all_clear),
    .ctrl_ing_enable      (ctrl_ing_enable),
    .ctrl_ing_lag_limit   (ctrl_ing_lag_limit),
    .ctrl_ing_commit_hold (ctrl_ing_commit_hold),
    .ing_ctrl_commit_ack  (ing_ctrl_commit_ack),
    .ing_ctrl_newest_seq  (ing_ctrl_newest_seq),
    .ing_ctrl_newest_valid(ing_ctrl_newest_valid),
    .ing_ctrl_started     (ing_ctrl_started),
    .ing_ctrl_lost        (ing_ctrl_lost),
    .ing_ctrl_event       (ing_ctrl_event),
    .ing_ctrl_fifo_level  (ing_ctrl_fifo_level),
    .ing_ctrl_fifo_hwm    (ing_ctrl_fifo_hwm),
    .ctrl_ing_hwm_clear   (ctrl_ing_hwm_clear),
    .ctrl_ing_beam_sel    (ctrl_ing_beam_sel),
    .ing_ctrl_beam_exp    (ing_ctrl_beam_exp),
    .ing_ctrl_beam_started(ing_ctrl_beam_started),
    .ing_ctrl_beam_lost   (ing_ctrl_beam_lost),
    .ing_ctrl_beam_held   (ing_ctrl_beam_held),
    .ing_ctrl_idle        (ing_ctrl_idle),
    .ing_rfi_valid        (ing_rfi_valid),
    .ing_rfi_item         (ing_rfi_item),
    .rfi_ing_ready        (rfi_ing_ready),
    .ing_out_resync_valid (ing_out_resync_valid),
    .ing_out_resync       (ing_out_resync),
    .out_ing_resync_ready (out_ing_resync_ready)
  );

  // RFI excision
  mfrb_rfi u_rfi (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_all_commit   (ctrl_all_commit),
    .ctrl_all_bank_info(ctrl_all_bank_info),
    .ctrl_rfi_seed     (ctrl_rfi_seed),
    .ing_rfi_valid     (ing_rfi_valid),
    .ing_rfi_item      (ing_rfi_item),
    .rfi_ing_ready     (rfi_ing_ready),
    .rfi_nrm_valid     (rfi_nrm_valid),
    .rfi_nrm_beat      (rfi_nrm_beat),
    .nrm_rfi_ready     (nrm_rfi_ready),
    .rfi_ctrl_idle     (rfi_ctrl_idle)
  );

  // Normalization
  mfrb_norm u_norm (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .ctrl_all_halt  (ctrl_all_halt),
    .ctrl_all_clear (ctrl_all_clear),
    .ctrl_all_commit(ctrl_all_commit),
    .rfi_nrm_valid  (rfi_nrm_valid),
    .rfi_nrm_beat   (rfi_nrm_beat),
    .nrm_rfi_ready  (nrm_rfi_ready),
    .nrm_dec_valid  (nrm_inj_valid),
    .nrm_dec_beat   (nrm_inj_beat),
    .dec_nrm_ready  (inj_nrm_ready),
    .nrm_ctrl_idle  (nrm_ctrl_idle)
  );

  // Pulse injector
  mfrb_inj u_inj (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_all_commit   (ctrl_all_commit),
    .ctrl_all_bank_info(ctrl_all_bank_info),
    .nrm_inj_valid     (nrm_inj_valid),
    .nrm_inj_beat      (nrm_inj_beat),
    .inj_nrm_ready     (inj_nrm_ready),
    .inj_dec_valid     (inj_dec_valid),
    .inj_dec_beat      (inj_dec_beat),
    .dec_inj_ready     (dec_inj_ready),
    .inj_ctrl_idle     (inj_ctrl_idle)
  );

  // Decimators
  mfrb_decim u_decim (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .ctrl_all_clear(ctrl_all_clear),
    .nrm_dec_valid (inj_dec_valid),
    .nrm_dec_beat  (inj_dec_beat),
    .dec_nrm_ready (dec_inj_ready),
    .dec_rw_valid  (dec_rw_valid),
    .dec_rw_beat   (dec_rw_beat),
    .rw_dec_ready  (rw_dec_ready),
    .dec_ctrl_idle (dec_ctrl_idle)
  );

  // Ring writer
  mfrb_ring_writer u_ring_writer (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_rw_hist_base (ctrl_all_mem_cfg.hist_base),
    .ctrl_rw_p1_base   (ctrl_all_mem_cfg.p1_base),
    .ctrl_rw_p2_base   (ctrl_all_mem_cfg.p2_base),
    .dec_rw_valid      (dec_rw_valid),
    .dec_rw_beat       (dec_rw_beat),
    .rw_dec_ready      (rw_dec_ready),
    .rw_mm_wr_valid    (cli_mm_wr_valid[MM_RING_WRITER]),
    .rw_mm_wr_beat     (cli_mm_wr_beat[MM_RING_WRITER]),
    .rw_mm_wr_fill     (rw_mm_wr_fill),
    .mm_rw_wr_ready    (mm_cli_wr_ready[MM_RING_WRITER]),
    .mm_rw_wr_done     (mm_cli_wr_done[MM_RING_WRITER]),
    .mm_rw_wr_done_err (mm_cli_wr_done_err[MM_RING_WRITER]),
    .rw_all_ring_state (rw_all_ring_state),
    .rd_rw_oldest      (rd_rw_oldest),
    .rd_rw_oldest_valid(rd_rw_oldest_valid),
    .rw_trl_gap_valid  (rw_trl_gap_valid),
    .rw_trl_gap_beam   (rw_trl_gap_beam),
    .rw_trl_gap_seq    (rw_trl_gap_seq),
    .rw_trl_gap_next   (rw_trl_gap_next),
    .rw_ctrl_overrun   (rw_ctrl_overrun),
    .rw_ctrl_idle      (rw_ctrl_idle)
  );

  // The ring writer only writes
  assign cli_mm_rd_valid[MM_RING_WRITER] = 1'b0;
  assign cli_mm_rd_req[MM_RING_WRITER]   = '0;

  // Dedispersion
  mfrb_fdmt u_fdmt (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .ctrl_all_halt         (ctrl_all_halt),
    .ctrl_all_clear        (ctrl_all_clear),
    .ctrl_all_commit       (ctrl_all_commit),
    .ctrl_all_bank_info    (ctrl_all_bank_info),
    .ctrl_all_mem_cfg      (ctrl_all_mem_cfg),
    .rw_all_ring_state     (rw_all_ring_state),
    .rd_rw_oldest          (sch_rw_oldest),
    .rd_rw_oldest_valid    (sch_rw_oldest_valid),
    .rd_mm_rd_valid        (cli_mm_rd_valid[MM_INPUT_READER]),
    .rd_mm_rd_req          (cli_mm_rd_req[MM_INPUT_READER]),
    .mm_rd_rd_ready        (mm_cli_rd_ready[MM_INPUT_READER]),
    .mm_rd_rd_valid        (mm_cli_rd_valid[MM_INPUT_READER]),
    .mm_rd_rd_data         (mm_cli_rd_data[MM_INPUT_READER]),
    .off_mm_rd_valid       (cli_mm_rd_valid[MM_FDMT]),
    .off_mm_rd_req         (cli_mm_rd_req[MM_FDMT]),
    .mm_off_rd_ready       (mm_cli_rd_ready[MM_FDMT]),
    .mm_off_rd_valid       (mm_cli_rd_valid[MM_FDMT]),
    .mm_off_rd_data        (mm_cli_rd_data[MM_FDMT]),
    .off_mm_wr_valid       (cli_mm_wr_valid[MM_FDMT]),
    .off_mm_wr_beat        (cli_mm_wr_beat[MM_FDMT]),
    .mm_off_wr_ready       (mm_cli_wr_ready[MM_FDMT]),
    .mm_off_wr_done        (mm_cli_wr_done[MM_FDMT]),
    .mm_off_wr_done_err    (mm_cli_wr_done_err[MM_FDMT]),
    .fdmt_trl_valid        (fdmt_trl_valid),
    .fdmt_trl_row          (fdmt_trl_row),
    .trl_fdmt_ready        (trl_fdmt_ready),
    .fdmt_ctrl_block_start (fdmt_ctrl_block_start),
    .fdmt_ctrl_block_done  (fdmt_ctrl_block_done),
    .fdmt_ctrl_block       (fdmt_ctrl_block),
    .fdmt_clu_issue        (fdmt_clu_issue),
    .fdmt_clu_issue_beam   (fdmt_clu_issue_beam),
    .fdmt_ctrl_oldest_valid(fdmt_ctrl_oldest_valid),
    .fdmt_ctrl_oldest_seq  (fdmt_ctrl_oldest_seq),
    .fdmt_ctrl_idle        (fdmt_ctrl_idle)
  );

  // The input reader only reads
  assign cli_mm_wr_valid[MM_INPUT_READER] = 1'b0;
  assign cli_mm_wr_beat[MM_INPUT_READER]  = '0;

  // Trial unit
  mfrb_trial u_trial (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .ctrl_all_halt      (ctrl_all_halt),
    .ctrl_all_clear     (ctrl_all_clear),
    .ctrl_all_commit    (ctrl_all_commit),
    .ctrl_all_bank_info (ctrl_all_bank_info),
    .ctrl_all_mem_cfg   (ctrl_all_mem_cfg),
    .rw_trl_gap_valid   (rw_trl_gap_valid),
    .rw_trl_gap_beam    (rw_trl_gap_beam),
    .rw_trl_gap_seq     (rw_trl_gap_seq),
    .rw_trl_gap_next    (rw_trl_gap_next),
    .fdmt_trl_valid     (fdmt_trl_valid),
    .fdmt_trl_row       (fdmt_trl_row),
    .trl_fdmt_ready     (trl_fdmt_ready),
    .trl_mm_rd_valid    (cli_mm_rd_valid[MM_TRIAL]),
    .trl_mm_rd_req      (cli_mm_rd_req[MM_TRIAL]),
    .mm_trl_rd_ready    (mm_cli_rd_ready[MM_TRIAL]),
    .mm_trl_rd_valid    (mm_cli_rd_valid[MM_TRIAL]),
    .mm_trl_rd_data     (mm_cli_rd_data[MM_TRIAL]),
    .trl_mm_wr_valid    (cli_mm_wr_valid[MM_TRIAL]),
    .trl_mm_wr_beat     (cli_mm_wr_beat[MM_TRIAL]),
    .mm_trl_wr_ready    (mm_cli_wr_ready[MM_TRIAL]),
    .mm_trl_wr_done     (mm_cli_wr_done[MM_TRIAL]),
    .mm_trl_wr_done_err (mm_cli_wr_done_err[MM_TRIAL]),
    .trl_clu_valid      (trl_clu_valid),
    .trl_clu_det        (trl_clu_det),
    .clu_trl_ready      (clu_trl_ready),
    .trl_ctrl_idle      (trl_ctrl_idle),
    .trl_ctrl_block_done(trl_ctrl_block_done)
  );

  // Clustering
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_clu_generation
    assign rw_clu_generation[beam] = rw_all_ring_state[beam][0].generation;
  end

  mfrb_cluster u_cluster (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .ctrl_all_halt      (ctrl_all_halt),
    .ctrl_all_clear     (ctrl_all_clear),
    .rw_clu_generation  (rw_clu_generation),
    .fdmt_clu_issue     (fdmt_clu_issue),
    .fdmt_clu_issue_beam(fdmt_clu_issue_beam),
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

  // Candidate queue and triggers
  mfrb_cq u_cq (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .ctrl_all_halt         (ctrl_all_halt),
    .ctrl_all_clear        (ctrl_all_clear),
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
    .dma_cq_adm_valid      (dma_cq_adm_valid),
    .dma_cq_adm_trigger    (dma_cq_adm_trigger),
    .dma_cq_adm_busy       (dma_cq_adm_busy),
    .cq_out_candidate_valid(cq_out_candidate_valid),
    .cq_out_candidate      (cq_out_candidate),
    .out_cq_candidate_ready(out_cq_candidate_ready),
    .cq_out_trigger_valid  (cq_out_trigger_valid),
    .cq_out_trigger        (cq_out_trigger),
    .out_cq_trigger_ready  (out_cq_trigger_ready),
    .cq_ctrl_candidate     (cq_ctrl_candidate),
    .cq_ctrl_trigger       (cq_ctrl_trigger),
    .cq_ctrl_cand_drop_rate(cq_ctrl_cand_drop_rate),
    .cq_ctrl_cand_drop_full(cq_ctrl_cand_drop_full),
    .cq_ctrl_trig_drop_rate(cq_ctrl_trig_drop_rate),
    .cq_ctrl_trig_drop_full(cq_ctrl_trig_drop_full),
    .cq_ctrl_idle          (cq_ctrl_idle)
  );

  // Cut-out DMA
  mfrb_cutout u_cutout (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .ctrl_all_halt             (ctrl_all_halt),
    .ctrl_all_clear            (ctrl_all_clear),
    .ctrl_all_mem_cfg          (ctrl_all_mem_cfg),
    .rw_all_ring_state         (rw_all_ring_state),
    .cq_dma_adm_valid          (cq_dma_adm_valid),
    .cq_dma_adm_req            (cq_dma_adm_req),
    .cq_dma_beam_clear         (cq_dma_beam_clear),
    .cq_dma_clear_beam         (cq_dma_clear_beam),
    .dma_cq_adm_valid          (dma_cq_adm_valid),
    .dma_cq_adm_trigger        (dma_cq_adm_trigger),
    .dma_cq_adm_busy           (dma_cq_adm_busy),
    .dma_mm_rd_valid           (cli_mm_rd_valid[MM_CUTOUT]),
    .dma_mm_rd_req             (cli_mm_rd_req[MM_CUTOUT]),
    .mm_dma_rd_ready           (mm_cli_rd_ready[MM_CUTOUT]),
    .mm_dma_rd_valid           (mm_cli_rd_valid[MM_CUTOUT]),
    .mm_dma_rd_data            (mm_cli_rd_data[MM_CUTOUT]),
    .dma_mm_wr_valid           (cli_mm_wr_valid[MM_CUTOUT]),
    .dma_mm_wr_beat            (cli_mm_wr_beat[MM_CUTOUT]),
    .mm_dma_wr_ready           (mm_cli_wr_ready[MM_CUTOUT]),
    .mm_dma_wr_done            (mm_cli_wr_done[MM_CUTOUT]),
    .mm_dma_wr_done_err        (mm_cli_wr_done_err[MM_CUTOUT]),
    .dma_out_cutout_valid      (dma_out_cutout_valid),
    .dma_out_cutout            (dma_out_cutout),
    .out_dma_cutout_ready      (out_dma_cutout_ready),
    .dma_rw_oldest             (dma_rw_oldest),
    .dma_rw_oldest_valid       (dma_rw_oldest_valid),
    .dma_ctrl_fill             (dma_ctrl_fill),
    .dma_ctrl_cutout_done      (dma_ctrl_cutout_done),
    .dma_ctrl_cutout_refused   (dma_ctrl_cutout_refused),
    .dma_ctrl_cutout_incomplete(dma_ctrl_cutout_incomplete),
    .dma_ctrl_cutout_timeout   (dma_ctrl_cutout_timeout),
    .dma_ctrl_idle             (dma_ctrl_idle)
  );

  // Merge the readers of the history ring
  // The DMA position is compared a cycle early and only selected here, so the
  // scheduler positions reach the ring writer without a 48-bit compare in front.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dma_older_q <= '0;
    end else begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        dma_older_q[beam] <= dma_rw_oldest_valid[beam] && (!sch_rw_oldest_valid[beam][0] ||
                             seq_before(dma_rw_oldest[beam], sch_rw_oldest[beam][0]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (dma_rw_oldest_valid[beam]) begin
        dma_oldest_q[beam] <= dma_rw_oldest[beam];
      end
    end
  end

  always_comb begin
    rd_rw_oldest = sch_rw_oldest;
    rd_rw_oldest_valid = sch_rw_oldest_valid;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (dma_older_q[beam]) begin
        rd_rw_oldest[beam][0] = dma_oldest_q[beam];
        rd_rw_oldest_valid[beam][0] = 1'b1;
      end
    end
  end

  // Gather the back-end events
  always_comb begin
    be_ctrl_event = '0;
    be_ctrl_event.candidate = cq_ctrl_candidate;
    be_ctrl_event.trigger = cq_ctrl_trigger;
    be_ctrl_event.cand_drop_rate = cq_ctrl_cand_drop_rate;
    be_ctrl_event.cand_drop_full = cq_ctrl_cand_drop_full;
    be_ctrl_event.trig_drop_rate = cq_ctrl_trig_drop_rate;
    be_ctrl_event.trig_drop_full = cq_ctrl_trig_drop_full;
    be_ctrl_event.cluster_evict = clu_ctrl_evict;
    be_ctrl_event.late_drop = clu_ctrl_late_drop;
    be_ctrl_event.cutout_done = dma_ctrl_cutout_done;
    be_ctrl_event.cutout_refused = dma_ctrl_cutout_refused;
    be_ctrl_event.cutout_incomplete = dma_ctrl_cutout_incomplete;
    be_ctrl_event.cutout_timeout = dma_ctrl_cutout_timeout;
    be_ctrl_event.block_done = fdmt_ctrl_block_done;
  end

  // Take the oldest sample from the FDMT, which keeps a block until the trial
  // unit has chosen its banks
  assign be_ctrl_oldest_valid = fdmt_ctrl_oldest_valid;
  assign be_ctrl_oldest_seq = fdmt_ctrl_oldest_seq;
  assign be_ctrl_idle = fdmt_ctrl_idle && trl_ctrl_idle && clu_ctrl_idle && cq_ctrl_idle &&
                        dma_ctrl_idle;

  // Memory manager
  mfrb_mm u_mm (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_mm_weight    (ctrl_mm_weight),
    .cli_mm_rd_valid   (cli_mm_rd_valid),
    .cli_mm_rd_req     (cli_mm_rd_req),
    .mm_cli_rd_ready   (mm_cli_rd_ready),
    .mm_cli_rd_valid   (mm_cli_rd_valid),
    .mm_cli_rd_data    (mm_cli_rd_data),
    .cli_mm_wr_valid   (cli_mm_wr_valid),
    .cli_mm_wr_beat    (cli_mm_wr_beat),
    .rw_mm_wr_fill     (rw_mm_wr_fill),
    .mm_cli_wr_ready   (mm_cli_wr_ready),
    .mm_cli_wr_done    (mm_cli_wr_done),
    .mm_cli_wr_done_err(mm_cli_wr_done_err),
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

  // Output records
  mfrb_out u_out (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .ctrl_all_halt         (ctrl_all_halt),
    .ctrl_all_clear        (ctrl_all_clear),
    .cq_out_trigger_valid  (cq_out_trigger_valid),
    .cq_out_trigger        (cq_out_trigger),
    .out_cq_trigger_ready  (out_cq_trigger_ready),
    .dma_out_cutout_valid  (dma_out_cutout_valid),
    .dma_out_cutout        (dma_out_cutout),
    .out_dma_cutout_ready  (out_dma_cutout_ready),
    .ing_out_resync_valid  (ing_out_resync_valid),
    .ing_out_resync        (ing_out_resync),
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

endmodule
