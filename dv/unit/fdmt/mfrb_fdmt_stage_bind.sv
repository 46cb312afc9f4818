// FDMT stage probe binds

bind mfrb_fdmt_reader mfrb_fdmt_stage_probe #(
  .STAGE(0)
) u_stage_probe (
  .clk       (clk),
  .rst_n     (rst_n),
  .enter_fire(sch_rd_valid && rd_sch_ready),
  .enter_last(1'b1),
  .enter_blk (sch_rd_blk),
  .leave_fire(rd_on_valid && on_rd_ready),
  .leave_last(rd_on_beat.last),
  .leave_blk (rd_on_beat.blk)
);

bind mfrb_fdmt_on mfrb_fdmt_stage_probe #(
  .STAGE(1)
) u_stage_probe (
  .clk       (clk),
  .rst_n     (rst_n),
  .enter_fire(rd_on_valid && on_rd_ready),
  .enter_last(rd_on_beat.last),
  .enter_blk (rd_on_beat.blk),
  .leave_fire(on_off_valid && off_on_ready),
  .leave_last(on_off_row.last),
  .leave_blk (on_off_row.blk)
);

bind mfrb_fdmt_off mfrb_fdmt_stage_probe #(
  .STAGE(2)
) u_stage_probe (
  .clk       (clk),
  .rst_n     (rst_n),
  .enter_fire(on_off_valid && off_on_ready),
  .enter_last(on_off_row.last),
  .enter_blk (on_off_row.blk),
  .leave_fire(off_sch_done_valid),
  .leave_last(1'b1),
  .leave_blk (off_sch_done_blk)
);
