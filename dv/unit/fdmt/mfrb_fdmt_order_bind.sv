// Row order checker at the FDMT output

bind mfrb_fdmt_tb mfrb_row_order_chk u_row_order_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(fdmt_trl_valid),
  .ready(tb_row_ready),
  .row  (fdmt_trl_row)
);
