// Checker binds for the units

bind mfrb_ctrl mfrb_ctrl_chk u_ctrl_chk (.*);
bind mfrb_ingest mfrb_ingest_chk u_ingest_chk (.*);
bind mfrb_ingest_fifo mfrb_ingest_fifo_chk #(
  .WIDTH      (WIDTH),
  .DEPTH      (DEPTH),
  .STAGE_DEPTH(STAGE_DEPTH)
) u_ingest_fifo_chk (.*);
bind mfrb_rfi mfrb_rfi_chk u_rfi_chk (.*);
bind mfrb_norm mfrb_norm_chk u_norm_chk (.*);
bind mfrb_inj mfrb_inj_chk u_inj_chk (.*);
bind mfrb_decim mfrb_decim_chk u_decim_chk (.*);
bind mfrb_ring_writer mfrb_ring_writer_chk u_ring_writer_chk (.*);
bind mfrb_ring_pack mfrb_ring_pack_chk u_ring_pack_chk (.*);
bind mfrb_ring_issue mfrb_ring_issue_chk u_ring_issue_chk (.*);
bind mfrb_mm mfrb_mm_chk u_mm_chk (.*);
bind mfrb_mm_wr mfrb_mm_wr_chk u_mm_wr_chk (.*);
bind mfrb_out mfrb_out_chk u_out_chk (.*);
bind mfrb_fdmt_sched mfrb_fdmt_sched_chk u_fdmt_sched_chk (.*);
bind mfrb_fdmt_reader mfrb_fdmt_reader_chk u_fdmt_reader_chk (.*);
bind mfrb_fdmt_on mfrb_fdmt_on_chk u_fdmt_on_chk (.*);
bind mfrb_fdmt_on_hist mfrb_fdmt_on_hist_chk u_fdmt_on_hist_chk (
  .clk(clk),
  .rst_n(rst_n),
  .ctrl_all_clear(ctrl_all_clear),
  .col_read(col_read),
  .col_write(col_write),
  .read_valid(stage_valid_q[READ_STAGE]),
  .read_line(read_line),
  .read_lines(meta_q[READ_STAGE].lines),
  .merge_valid(stage_valid_q[MERGE_STAGE]),
  .merge_words(meta_q[MERGE_STAGE].total),
  .carry_valid_q(carry_valid_q),
  .carry_hit(carry_hit)
);
bind mfrb_trial mfrb_trial_chk u_trial_chk (.*);

// The cluster checker also reads the block counts of every beam
bind mfrb_cluster mfrb_cluster_chk u_cluster_chk (
  .*,
  .beam_moved      (u_seq.u_beam.moved),
  .beam_behind     (u_seq.u_beam.block_behind),
  .beam_epoch_count(u_seq.u_beam.beam_epoch_count),
  .beam_waiting    (u_seq.u_beam.waiting_q),
  .beam_older      (u_seq.u_beam.older_q)
);

bind mfrb_cq mfrb_cq_chk u_cq_chk (.*);
bind mfrb_cutout mfrb_cutout_chk u_cutout_chk (.*);
bind mfrb_ring_track mfrb_ring_track_chk #(
  .POS_W   (POS_W),
  .FILL_W  (FILL_W),
  .QUEUE_W (QUEUE_W),
  .LEAD_MAX(LEAD_MAX)
) u_ring_track_chk (.*);
bind mfrb_mm_rd_tracker mfrb_mm_rd_tracker_chk #(.NUM_IDS(NUM_IDS)) u_rd_tracker_chk (.*);

// The off-chip engine checker also watches internal queues of its submodules
bind mfrb_fdmt_off mfrb_fdmt_off_chk u_fdmt_off_chk (
  .clk(clk),
  .rst_n(rst_n),
  .ctrl_all_halt(ctrl_all_halt),
  .ctrl_all_clear(ctrl_all_clear),
  .ctrl_off_fdmt_base(ctrl_off_fdmt_base),
  .on_off_valid(on_off_valid),
  .on_off_row(on_off_row),
  .off_on_ready(off_on_ready),
  .off_mm_rd_valid(off_mm_rd_valid),
  .off_mm_rd_req(off_mm_rd_req),
  .mm_off_rd_ready(mm_off_rd_ready),
  .mm_off_rd_valid(mm_off_rd_valid),
  .mm_off_rd_data(mm_off_rd_data),
  .off_mm_wr_valid(off_mm_wr_valid),
  .off_mm_wr_beat(off_mm_wr_beat),
  .mm_off_wr_ready(mm_off_wr_ready),
  .mm_off_wr_done(mm_off_wr_done),
  .fdmt_trl_valid(fdmt_trl_valid),
  .fdmt_trl_row(fdmt_trl_row),
  .trl_fdmt_ready(trl_fdmt_ready),
  .off_sch_done_valid(off_sch_done_valid),
  .off_sch_done_blk(off_sch_done_blk),
  .off_ctrl_idle(off_ctrl_idle),
  .ctx_alloc(alloc),
  .ctx_alloc_index(alloc_ptr_q),
  .ctx_sweep(sweep_ctx_valid && sweep_ctx_ready),
  .ctx_sweep_index(sweep_ptr_q),
  .ctx_start(seq_start),
  .ctx_start_index(seq_ptr_q),
  .fifo_push({
    u_write.beat_valid_q,
    u_write.beat_valid_q,
    res_valid && res.report,
    u_prefetch.rec_push,
    u_ring.walk_valid_q[2],
    u_ring.req_valid_q[4],
    u_ring.issue
  }),
  .fifo_in_ready({
    u_write.u_wr_fifo.in_ready,
    u_write.u_code_fifo.in_ready,
    u_out_fifo.in_ready,
    u_prefetch.u_rec_fifo.in_ready,
    u_ring.u_walk_fifo.in_ready,
    u_ring.u_req_fifo.in_ready,
    u_ring.desc_ready
  }),
  .store_write(u_prefetch.data_valid_q && (u_prefetch.store_we != '0)),
  .store_pair(u_prefetch.data_pair_q),
  .store_overwrite((u_prefetch.arrived_q[u_prefetch.data_pair_q] & u_prefetch.store_we) != '0),
  .loaded_pairs(u_prefetch.loaded_q),
  .swept_pairs(u_ring.swept_q),
  .beat_collision(u_write.pad_valid_q && u_write.tile_valid),
  .window_accept(u_lanes.accept),
  .window_lane({u_lanes.head.lane[1].valid, u_lanes.head.lane[0].valid}),
  .window_high({u_lanes.head.lane[1].high, u_lanes.head.lane[0].high}),
  .window_base(u_lanes.base_q),
  .window_hold(u_lanes.hold_valid_q)
);

// Rows must reach the trial unit in block order. The checker watches the
// trial unit's row input from the top level, so unit testbenches that drive
// the trial unit directly do not take it.
bind mfrb_top mfrb_row_order_chk u_row_order_chk (
  .clk  (clk),
  .rst_n(rst_sync_n),
  .valid(fdmt_trl_valid),
  .ready(trl_fdmt_ready),
  .row  (fdmt_trl_row)
);

// The scheduler, the cluster unit and the cut-out admission count every
// beam's epochs apart. The checker reads the counters by hierarchical name
// from the top level.
bind mfrb_top mfrb_epoch_count_chk u_epoch_count_chk (
  .clk        (clk),
  .rst_n      (rst_sync_n),
  .sched_count(u_fdmt.u_sched.epoch_count_q),
  .clu_count  (u_cluster.u_seq.u_beam.epoch_count_q),
  .adm_count  (u_cutout.u_adm.epoch_count_q)
);

// Test plan cover points on the nets of the top level
bind mfrb_top mfrb_cover u_cover (.*);
