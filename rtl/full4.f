rtl/cfg/full4/mfrb_cfg_pkg.sv
rtl/cfg/full/mfrb_fdmt_tab_pkg.sv
rtl/cfg/full/mfrb_box_tab_pkg.sv
rtl/mfrb_pkg.sv
rtl/mfrb_reg_pkg.sv
rtl/mfrb_fdmt_off_pkg.sv
rtl/mfrb_fdmt_on_pkg.sv
rtl/mfrb_trial_pkg.sv
rtl/mfrb_cluster_pkg.sv
rtl/mfrb_cq_pkg.sv
rtl/mfrb_bank_sel.sv
rtl/mfrb_cluster.sv
rtl/mfrb_cluster_beam.sv
rtl/mfrb_cluster_cmp.sv
rtl/mfrb_cluster_seq.sv
rtl/mfrb_cluster_table.sv
rtl/mfrb_cq.sv
rtl/mfrb_cq_fifo.sv
rtl/mfrb_cq_rate.sv
rtl/mfrb_ctrl.sv
rtl/mfrb_ctrl_bank.sv
rtl/mfrb_ctrl_counter.sv
rtl/mfrb_cutout.sv
rtl/mfrb_cutout_adm.sv
rtl/mfrb_cutout_copy.sv
rtl/mfrb_decim.sv
rtl/mfrb_decim_pass.sv
rtl/mfrb_fdmt.sv
rtl/mfrb_fdmt_off.sv
rtl/mfrb_fdmt_off_buf.sv
rtl/mfrb_fdmt_off_code.sv
rtl/mfrb_fdmt_off_fifo.sv
rtl/mfrb_fdmt_off_iter.sv
rtl/mfrb_fdmt_off_lanes.sv
rtl/mfrb_fdmt_off_prefetch.sv
rtl/mfrb_fdmt_off_ring.sv
rtl/mfrb_fdmt_off_slot.sv
rtl/mfrb_fdmt_off_write.sv
rtl/mfrb_fdmt_on.sv
rtl/mfrb_fdmt_on_buf.sv
rtl/mfrb_fdmt_on_hist.sv
rtl/mfrb_fdmt_on_hist_col.sv
rtl/mfrb_fdmt_on_inbuf.sv
rtl/mfrb_fdmt_on_init.sv
rtl/mfrb_fdmt_on_iter.sv
rtl/mfrb_fdmt_on_lanes.sv
rtl/mfrb_fdmt_on_out.sv
rtl/mfrb_fdmt_on_subq.sv
rtl/mfrb_fdmt_reader.sv
rtl/mfrb_fdmt_sched.sv
rtl/mfrb_fifo.sv
rtl/mfrb_fifo_ram.sv
rtl/mfrb_ingest.sv
rtl/mfrb_ingest_fifo.sv
rtl/mfrb_ingest_skid.sv
rtl/mfrb_ingest_hdr.sv
rtl/mfrb_ingest_lag.sv
rtl/mfrb_ingest_seq.sv
rtl/mfrb_inj.sv
rtl/mfrb_inj_zdm.sv
rtl/mfrb_mm.sv
rtl/mfrb_mm_arb.sv
rtl/mfrb_mm_rd.sv
rtl/mfrb_mm_rd_split.sv
rtl/mfrb_mm_rd_tracker.sv
rtl/mfrb_mm_rob.sv
rtl/mfrb_mm_wr.sv
rtl/mfrb_mm_wr_comb.sv
rtl/mfrb_mm_wr_done.sv
rtl/mfrb_norm.sv
rtl/mfrb_norm_recip.sv
rtl/mfrb_out.sv
rtl/mfrb_ram_1r1w.sv
rtl/mfrb_ram_sp.sv
rtl/mfrb_rfi.sv
rtl/mfrb_rfi_cfg.sv
rtl/mfrb_rfi_stats.sv
rtl/mfrb_rfi_unpack.sv
rtl/mfrb_rfi_zdm.sv
rtl/mfrb_ring_fill.sv
rtl/mfrb_ring_gapq.sv
rtl/mfrb_ring_issue.sv
rtl/mfrb_ring_pack.sv
rtl/mfrb_ring_track.sv
rtl/mfrb_ring_writer.sv
rtl/mfrb_rst_sync.sv
rtl/mfrb_top.sv
rtl/mfrb_trial.sv
rtl/mfrb_trial_box.sv
rtl/mfrb_trial_box_lane.sv
rtl/mfrb_trial_box_sum.sv
rtl/mfrb_trial_gap.sv
rtl/mfrb_trial_ctx.sv
rtl/mfrb_trial_fetch.sv
rtl/mfrb_trial_peak.sv
rtl/mfrb_trial_snr.sv
rtl/mfrb_trial_stats_ram.sv
rtl/mfrb_trial_stats.sv
rtl/mfrb_trial_wr.sv
