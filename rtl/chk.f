rtl/chk/mfrb_cluster_chk.sv
rtl/chk/mfrb_cq_chk.sv
rtl/chk/mfrb_ctrl_chk.sv
rtl/chk/mfrb_cutout_chk.sv
rtl/chk/mfrb_decim_chk.sv
rtl/chk/mfrb_fdmt_off_chk.sv
rtl/chk/mfrb_fdmt_on_chk.sv
rtl/chk/mfrb_fdmt_on_hist_chk.sv
rtl/chk/mfrb_fdmt_reader_chk.sv
rtl/chk/mfrb_fdmt_sched_chk.sv
rtl/chk/mfrb_fifo_chk.sv
rtl/chk/mfrb_ingest_chk.sv
rtl/chk/mfrb_ingest_fifo_chk.sv
rtl/chk/mfrb_inj_chk.sv
rtl/chk/mfrb_mm_chk.sv
rtl/chk/mfrb_mm_wr_chk.sv
rtl/chk/mfrb_mm_rd_tracker_chk.sv
rtl/chk/mfrb_mm_head_chk.sv
rtl/chk/mfrb_norm_chk.sv
rtl/chk/mfrb_out_chk.sv
rtl/chk/mfrb_ram_chk.sv
rtl/chk/mfrb_rfi_chk.sv
rtl/chk/mfrb_ring_writer_chk.sv
rtl/chk/mfrb_ring_pack_chk.sv
rtl/chk/mfrb_ring_issue_chk.sv
rtl/chk/mfrb_row_order_chk.sv
rtl/chk/mfrb_epoch_count_chk.sv
rtl/chk/mfrb_trial_chk.sv
rtl/chk/mfrb_ring_track_chk.sv
rtl/chk/mfrb_cover.sv
rtl/chk/mfrb_prim_bind.sv
rtl/chk/mfrb_bind.sv
