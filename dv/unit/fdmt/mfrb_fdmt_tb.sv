// FDMT subsystem testbench top

module mfrb_fdmt_tb
  import mfrb_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic                                        tb_halt,
  input  logic                                        tb_clear,
  input  logic                                        tb_commit_valid,
  input  logic [              BANK_W-1:0]             tb_commit_bank,
  input  logic [          NUM_PASSES-1:0]             tb_commit_pass_en,
  input  logic [           NUM_BANKS-1:0]             tb_bank_valid,
  input  logic [           NUM_BANKS-1:0][BANK_W-1:0] tb_bank_rank,
  input  logic [           NUM_BANKS-1:0][ SEQ_W-1:0] tb_bank_eff,
  input  logic [              PAGE_W-1:0]             tb_hist_base,
  input  logic [              PAGE_W-1:0]             tb_p1_base,
  input  logic [              PAGE_W-1:0]             tb_p2_base,
  input  logic [              PAGE_W-1:0]             tb_fdmt_base,
  input  logic [NUM_BEAMS*NUM_PASSES-1:0]             tb_ring_started,
  input  logic [NUM_BEAMS*NUM_PASSES-1:0]             tb_ring_generation,
  input  logic [NUM_BEAMS*NUM_PASSES-1:0][ SEQ_W-1:0] tb_ring_epoch,
  input  logic [NUM_BEAMS*NUM_PASSES-1:0][ SEQ_W-1:0] tb_ring_durable,
  input  logic [NUM_BEAMS*NUM_PASSES-1:0][ SEQ_W-1:0] tb_ring_valid_from,
  output logic [NUM_BEAMS*NUM_PASSES-1:0]             tb_oldest_valid,
  output logic [NUM_BEAMS*NUM_PASSES-1:0][ SEQ_W-1:0] tb_oldest,
  input  logic                                        tb_row_ready,
  output logic                                        tb_row_valid,
  output logic [              BEAM_W-1:0]             tb_row_beam,
  output logic [              PASS_W-1:0]             tb_row_pass,
  output logic [               SEQ_W-1:0]             tb_row_start,
  output logic                                        tb_row_first,
  output logic [              BANK_W-1:0]             tb_row_bank,
  output logic [               ROW_W-1:0]             tb_row_index,
  output logic                                        tb_row_last,
  output logic [          AXI_DATA_W-1:0]             tb_row_data,
  output logic                                        tb_block_start,
  output logic                                        tb_block_done,
  output logic [              BEAM_W-1:0]             tb_block_beam,
  output logic [              PASS_W-1:0]             tb_block_pass,
  output logic [               SEQ_W-1:0]             tb_block_seq,
  output logic                                        tb_block_first,
  output logic [              BANK_W-1:0]             tb_block_bank,
  output logic                                        tb_fdmt_oldest_valid,
  output logic [               SEQ_W-1:0]             tb_fdmt_oldest_seq,
  output logic                                        tb_fdmt_idle,
  output logic                                        tb_off_rd_fire,
  output logic [          MEM_ADDR_W-1:0]             tb_off_rd_addr,
  output logic [        MM_REQ_LEN_W-1:0]             tb_off_rd_len,
  output logic                                        tb_off_rd_data,
  output logic                                        tb_off_wr_fire,
  output logic [          MEM_ADDR_W-1:0]             tb_off_wr_addr,
  output logic                                        tb_off_wr_mark,
  output logic                                        tb_off_wr_done,
  output logic                                        tb_off_wr_err,
  output logic                                        tb_rd_rd_fire,
  output logic [          MEM_ADDR_W-1:0]             tb_rd_rd_addr,
  output logic [        MM_REQ_LEN_W-1:0]             tb_rd_rd_len,
  output logic                                        tb_mm_idle,
  output logic [            AXI_ID_W-1:0]             m_axi_awid,
  output logic [          AXI_ADDR_W-1:0]             m_axi_awaddr,
  output logic [           AXI_LEN_W-1:0]             m_axi_awlen,
  output logic [                     2:0]             m_axi_awsize,
  output logic [                     1:0]             m_axi_awburst,
  output logic                                        m_axi_awvalid,
  input  logic                                        m_axi_awready,
  output logic [          AXI_DATA_W-1:0]             m_axi_wdata,
  output logic [          AXI_STRB_W-1:0]             m_axi_wstrb,
  output logic                                        m_axi_wlast,
  output logic                                        m_axi_wvalid,
  input  logic                                        m_axi_wready,
  input  logic [            AXI_ID_W-1:0]             m_axi_bid,
  input  logic [                     1:0]             m_axi_bresp,
  input  logic                                        m_axi_bvalid,
  output logic                                        m_axi_bready,
  output logic [            AXI_ID_W-1:0]             m_axi_arid,
  output logic [          AXI_ADDR_W-1:0]             m_axi_araddr,
  output logic [           AXI_LEN_W-1:0]             m_axi_arlen,
  output logic [                     2:0]             m_axi_arsize,
  output logic [                     1:0]             m_axi_arburst,
  output logic                                        m_axi_arvalid,
  input  logic                                        m_axi_arready,
  input  logic [            AXI_ID_W-1:0]             m_axi_rid,
  input  logic [          AXI_DATA_W-1:0]             m_axi_rdata,
  input  logic [                     1:0]             m_axi_rresp,
  input  logic                                        m_axi_rlast,
  input  logic                                        m_axi_rvalid,
  output logic                                        m_axi_rready
);

  // Default weights of MM_WEIGHT
  localparam logic [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] WEIGHTS = 16'h1482;

  cfg_commit_t                                             ctrl_all_commit;
  bank_info_t  [ NUM_BANKS-1:0]                            ctrl_all_bank_info;
  mem_cfg_t                                                ctrl_all_mem_cfg;
  ring_state_t [ NUM_BEAMS-1:0][NUM_PASSES-1:0]            rw_all_ring_state;
  logic        [ NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest;
  logic        [ NUM_BEAMS-1:0][NUM_PASSES-1:0]            rd_rw_oldest_valid;

  logic                                                    fdmt_trl_valid;
  fdmt_row_t                                               fdmt_trl_row;
  logic                                                    fdmt_ctrl_block_start;
  logic                                                    fdmt_ctrl_block_done;
  fdmt_blk_t                                               fdmt_ctrl_block;

  logic        [MM_CLIENTS-1:0]                            cli_mm_rd_valid;
  mm_rd_req_t  [MM_CLIENTS-1:0]                            cli_mm_rd_req;
  logic        [MM_CLIENTS-1:0]                            mm_cli_rd_ready;
  logic        [MM_CLIENTS-1:0]                            mm_cli_rd_valid;
  mm_rd_data_t [MM_CLIENTS-1:0]                            mm_cli_rd_data;
  logic        [MM_CLIENTS-1:0]                            cli_mm_wr_valid;
  mm_wr_beat_t [MM_CLIENTS-1:0]                            cli_mm_wr_beat;
  logic        [MM_CLIENTS-1:0]                            mm_cli_wr_ready;
  logic        [MM_CLIENTS-1:0]                            mm_cli_wr_done;
  logic        [MM_CLIENTS-1:0]                            mm_cli_wr_done_err;
  mm_status_t                                              mm_ctrl_status;
  logic                                                    mm_ctrl_rd_err;
  logic                                                    mm_ctrl_wr_err;

  // Build the control inputs
  always_comb begin
    ctrl_all_commit = '0;
    ctrl_all_commit.valid = tb_commit_valid;
    ctrl_all_commit.bank = tb_commit_bank;
    ctrl_all_commit.set.pass_en = tb_commit_pass_en;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ctrl_all_bank_info[bank].valid = tb_bank_valid[bank];
      ctrl_all_bank_info[bank].reset_loaded = 1'b0;
      ctrl_all_bank_info[bank].rank = tb_bank_rank[bank];
      ctrl_all_bank_info[bank].eff = tb_bank_eff[bank];
    end
    ctrl_all_mem_cfg = '0;
    ctrl_all_mem_cfg.hist_base = tb_hist_base;
    ctrl_all_mem_cfg.p1_base = tb_p1_base;
    ctrl_all_mem_cfg.p2_base = tb_p2_base;
    ctrl_all_mem_cfg.fdmt_base = tb_fdmt_base;
  end

  // Map the ring positions and the oldest samples
  always_comb begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        rw_all_ring_state[beam][pass].started = tb_ring_started[beam*NUM_PASSES+pass];
        rw_all_ring_state[beam][pass].generation = tb_ring_generation[beam*NUM_PASSES+pass];
        rw_all_ring_state[beam][pass].epoch = tb_ring_epoch[beam*NUM_PASSES+pass];
        rw_all_ring_state[beam][pass].durable = tb_ring_durable[beam*NUM_PASSES+pass];
        rw_all_ring_state[beam][pass].valid_from = tb_ring_valid_from[beam*NUM_PASSES+pass];
        tb_oldest_valid[beam*NUM_PASSES+pass] = rd_rw_oldest_valid[beam][pass];
        tb_oldest[beam*NUM_PASSES+pass] = rd_rw_oldest[beam][pass];
      end
    end
  end

  // Split the row and block records
  assign tb_row_valid = fdmt_trl_valid;
  assign tb_row_beam = fdmt_trl_row.blk.beam;
  assign tb_row_pass = fdmt_trl_row.blk.pass;
  assign tb_row_start = fdmt_trl_row.blk.start;
  assign tb_row_first = fdmt_trl_row.blk.first;
  assign tb_row_bank = fdmt_trl_row.blk.bank;
  assign tb_row_index = fdmt_trl_row.row;
  assign tb_row_last = fdmt_trl_row.last;
  assign tb_row_data = fdmt_trl_row.sample;
  assign tb_block_start = fdmt_ctrl_block_start;
  assign tb_block_done = fdmt_ctrl_block_done;
  assign tb_block_beam = fdmt_ctrl_block.beam;
  assign tb_block_pass = fdmt_ctrl_block.pass;
  assign tb_block_seq = fdmt_ctrl_block.start;
  assign tb_block_first = fdmt_ctrl_block.first;
  assign tb_block_bank = fdmt_ctrl_block.bank;

  // Watch clients 1 and 2 at the memory manager
  assign tb_off_rd_fire = cli_mm_rd_valid[MM_FDMT] && mm_cli_rd_ready[MM_FDMT];
  assign tb_off_rd_addr = cli_mm_rd_req[MM_FDMT].addr;
  assign tb_off_rd_len = cli_mm_rd_req[MM_FDMT].len;
  assign tb_off_rd_data = mm_cli_rd_valid[MM_FDMT];
  assign tb_off_wr_fire = cli_mm_wr_valid[MM_FDMT] && mm_cli_wr_ready[MM_FDMT];
  assign tb_off_wr_addr = cli_mm_wr_beat[MM_FDMT].addr;
  assign tb_off_wr_mark = cli_mm_wr_beat[MM_FDMT].mark;
  assign tb_off_wr_done = mm_cli_wr_done[MM_FDMT];
  assign tb_off_wr_err = mm_cli_wr_done_err[MM_FDMT];
  assign tb_rd_rd_fire = cli_mm_rd_valid[MM_INPUT_READER] && mm_cli_rd_ready[MM_INPUT_READER];
  assign tb_rd_rd_addr = cli_mm_rd_req[MM_INPUT_READER].addr;
  assign tb_rd_rd_len = cli_mm_rd_req[MM_INPUT_READER].len;
  assign tb_mm_idle = mm_ctrl_status.idle;

  // Tie off the clients outside the subsystem
  always_comb begin
    cli_mm_rd_valid[MM_RING_WRITER] = 1'b0;
    cli_mm_rd_req[MM_RING_WRITER] = '0;
    cli_mm_wr_valid[MM_RING_WRITER] = 1'b0;
    cli_mm_wr_beat[MM_RING_WRITER] = '0;
    cli_mm_wr_valid[MM_INPUT_READER] = 1'b0;
    cli_mm_wr_beat[MM_INPUT_READER] = '0;
    for (int client = MM_TRIAL; client < MM_CLIENTS; client++) begin
      cli_mm_rd_valid[client] = 1'b0;
      cli_mm_rd_req[client]   = '0;
      cli_mm_wr_valid[client] = 1'b0;
      cli_mm_wr_beat[client]  = '0;
    end
  end

  mfrb_fdmt u_fdmt (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_halt         (tb_halt),
    .ctrl_all_clear        (tb_clear),
    .ctrl_all_commit       (ctrl_all_commit),
    .ctrl_all_bank_info    (ctrl_all_bank_info),
    .ctrl_all_mem_cfg      (ctrl_all_mem_cfg),
    .rw_all_ring_state     (rw_all_ring_state),
    .rd_rw_oldest          (rd_rw_oldest),
    .rd_rw_oldest_valid    (rd_rw_oldest_valid),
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
    .trl_fdmt_ready        (tb_row_ready),
    .fdmt_ctrl_block_start (fdmt_ctrl_block_start),
    .fdmt_ctrl_block_done  (fdmt_ctrl_block_done),
    .fdmt_ctrl_block       (fdmt_ctrl_block),
    .fdmt_ctrl_oldest_valid(tb_fdmt_oldest_valid),
    .fdmt_ctrl_oldest_seq  (tb_fdmt_oldest_seq),
    .fdmt_ctrl_idle        (tb_fdmt_idle)
  );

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
    .rw_mm_wr_fill     (1'b0),
    .mm_cli_wr_ready   (mm_cli_wr_ready),
    .mm_cli_wr_done    (mm_cli_wr_done),
    .mm_cli_wr_done_err(mm_cli_wr_done_err),
    .ctrl_mm_weight    (WEIGHTS),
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

endmodule
