// Testbench probe binds

bind mfrb_fdmt tb_fdmt_probe u_tb_fdmt_probe (
  .clk                  (clk),
  .rst_n                (rst_n),
  .rw_all_ring_state    (rw_all_ring_state),
  .rd_mm_rd_valid       (rd_mm_rd_valid),
  .mm_rd_rd_ready       (mm_rd_rd_ready),
  .mm_rd_rd_valid       (mm_rd_rd_valid),
  .mm_rd_rd_data        (mm_rd_rd_data),
  .off_mm_rd_valid      (off_mm_rd_valid),
  .mm_off_rd_ready      (mm_off_rd_ready),
  .mm_off_rd_valid      (mm_off_rd_valid),
  .mm_off_rd_data       (mm_off_rd_data),
  .fdmt_trl_valid       (fdmt_trl_valid),
  .fdmt_trl_row         (fdmt_trl_row),
  .trl_fdmt_ready       (trl_fdmt_ready),
  .fdmt_ctrl_block_start(fdmt_ctrl_block_start),
  .fdmt_ctrl_block_done (fdmt_ctrl_block_done),
  .fdmt_ctrl_block      (fdmt_ctrl_block)
);

bind mfrb_top tb_axi_read_probe u_tb_axi_read_probe (
  .clk          (clk),
  .rst_n        (rst_n),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_arready(m_axi_arready),
  .m_axi_araddr (m_axi_araddr),
  .m_axi_arlen  (m_axi_arlen)
);

bind mfrb_mm tb_mm_probe u_tb_mm_probe (
  .clk            (clk),
  .rst_n          (rst_n),
  .cli_mm_rd_valid(cli_mm_rd_valid),
  .cli_mm_wr_valid(cli_mm_wr_valid),
  .mm_cli_rd_valid(mm_cli_rd_valid)
);

bind mfrb_ctrl tb_ctrl_probe u_tb_ctrl_probe (
  .clk           (clk),
  .rst_n         (rst_n),
  .psel          (psel),
  .penable       (penable),
  .pwrite        (pwrite),
  .paddr         (paddr),
  .pwdata        (pwdata),
  .pstrb         (pstrb),
  .ctrl_all_clear(ctrl_all_clear)
);
