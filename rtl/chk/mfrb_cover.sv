// Test plan cover points

module mfrb_cover
  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;
(
  input logic                              clk,
  input logic                              rst_n,
  input logic                              rst_sync_n,
  input logic                              s_axis_tvalid,
  input logic                              s_axis_tready,
  input logic                              m_axis_tvalid,
  input logic                              m_axis_tready,
  input logic                              psel,
  input logic                              penable,
  input logic                              pwrite,
  input logic        [     REG_ADDR_W-1:0] paddr,
  input logic        [               31:0] prdata,
  input logic                              pslverr,
  input logic                              irq,
  input logic                              ctrl_all_halt,
  input cfg_commit_t                       ctrl_all_commit,
  input ing_event_t                        ing_ctrl_event,
  input logic        [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_level,
  input logic                              rw_ctrl_overrun,
  input logic                              rw_mm_wr_fill,
  input logic        [     MM_CLIENTS-1:0] cli_mm_rd_valid,
  input logic        [     MM_CLIENTS-1:0] cli_mm_wr_valid,
  input mm_status_t                        mm_ctrl_status,
  input logic                              fdmt_ctrl_block_start,
  input fdmt_blk_t                         fdmt_ctrl_block,
  input logic                              trl_clu_valid,
  input be_event_t                         be_ctrl_event
);

  logic status_read;
  logic cutout_busy;

  // Decode the observed register reads
  assign status_read = psel && penable && !pwrite && paddr == REG_COMMIT_STATUS;
  assign cutout_busy = cli_mm_rd_valid[MM_CUTOUT] || cli_mm_wr_valid[MM_CUTOUT];

  // Cover the register interface
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) psel && penable && pslverr);

  c_commit_accepted :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctrl_all_commit.valid);

  c_commit_refused_newest :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    status_read && prdata[0] && prdata[2:1] == 2'd1);

  c_commit_refused_order :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    status_read && prdata[0] && prdata[2:1] == 2'd2);

  c_commit_refused_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    status_read && prdata[0] && prdata[2:1] == 2'd3);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $rose(irq));

  // Cover the ingest events
  c_header_fault :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.hdr_err);

  c_beam_fault :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.beam_err);

  c_length_fault :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.len_err);

  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.dup);

  c_jump :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.jump);

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.resync);

  c_resync_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.resync_drop);

  c_gap :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.gap_samples != '0);

  c_lag_fill :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.lag_samples != '0);

  c_beam_lost :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.beam_lost);

  c_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.flagged);

  c_input_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ing_ctrl_event.in_stall);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    ing_ctrl_fifo_level == IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH));

  // Cover the rings and the FDMT
  c_ring_overrun :
  cover property (@(posedge clk) disable iff (!rst_sync_n) rw_ctrl_overrun);

  c_fill_beside_cutout :
  cover property (@(posedge clk) disable iff (!rst_sync_n) rw_mm_wr_fill && cutout_busy);

  c_first_block_last_pass :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    fdmt_ctrl_block_start && fdmt_ctrl_block.first && fdmt_ctrl_block.pass == PASS_W'(NUM_PASSES - 1));

  // Cover the back-end events
  c_detection :
  cover property (@(posedge clk) disable iff (!rst_sync_n) trl_clu_valid);

  c_candidate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.candidate);

  c_trigger :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.trigger);

  // An eviction is raised only when a detection finds the cluster table full
  c_cluster_table_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cluster_evict);

  c_late_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.late_drop);

  c_cand_drop_rate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cand_drop_rate);

  c_cand_drop_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cand_drop_full);

  c_trig_drop_rate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.trig_drop_rate);

  c_trig_drop_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.trig_drop_full);

  c_cutout_done :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cutout_done);

  c_cutout_refused :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cutout_refused);

  c_cutout_incomplete :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cutout_incomplete);

  c_cutout_timeout :
  cover property (@(posedge clk) disable iff (!rst_sync_n) be_ctrl_event.cutout_timeout);

  c_output_held :
  cover property (@(posedge clk) disable iff (!rst_sync_n) m_axis_tvalid && !m_axis_tready);

  // Cover the resets under traffic
  c_hard_reset_in_stream :
  cover property (@(posedge clk) $past(rst_n && s_axis_tvalid) && !rst_n);

  c_hard_reset_memory_busy :
  cover property (@(posedge clk) $past(rst_n && rst_sync_n && !mm_ctrl_status.idle) && !rst_n);

  c_search_reset_in_stream :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctrl_all_halt && s_axis_tvalid && !s_axis_tready);

  c_search_reset_during_fill :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctrl_all_halt && rw_mm_wr_fill);

endmodule
