# Timing constraints, one clock at 600 MHz

# ASAP7 libraries count time in picoseconds.
set clock_port clk
set clock_period 1666.67

# Unit boundary budgets
# Units are laid out one by one, so the port delays are all that stands for the
# path between two units. Every net between units gets an arrival share of the
# period: the driving unit must deliver it by that share (its output delay is
# the rest of the period) and the receiving unit may take it no earlier (its
# input delay is the share). Both ends of a net carry one share, so the two
# budgets add up to one period. A port not listed below has a share of 40 %.
set default_share 0.40

# Nets on a path through a unit get earlier shares at the input of that unit
# and later ones at its output, so that the unit has the difference for its
# logic between the two. Both ports of a net are listed under their own names
# where the names differ (the decimators' ports face the injector's nets). The
# memory manager takes the valids of all its clients on one bus, at the latest
# share of its drivers, so the earlier drivers keep some slack. The memory
# configuration carries its share into the units that take it under their own
# port names, and the parents join the units' idle flags before the control
# unit takes them, so the joined flags come later than their parts.
# The beam view of ingest leaves a flop and crosses a large die, and the
# control unit only takes it into its read register, so it arrives at 50 %.
# The reader's beat and valid are gated by its sample count on a wide fanout,
# and the on-chip input buffer only loads them into flops, so they arrive at
# 70 % and 60 %.
# The ring writer takes the decimators' beats into an input buffer with a
# registered ready, so those beats arrive late and the ready keeps the default.
# The box stage drives its peak info straight from its last register, and the
# peak finder selects the context's thresholds by its tag, so it arrives at 25 %.
array set arrival_share {
  rst_n                   0.25
  rst_sync_n              0.25
  ctrl_all_halt           0.20
  ctrl_all_clear          0.25
  ctrl_ing_enable         0.20
  ctrl_ing_lag_limit      0.30
  ctrl_ing_commit_hold    0.20
  psel                    0.25
  penable                 0.25
  pwrite                  0.25
  paddr                   0.25
  pwdata                  0.25
  pstrb                   0.25
  ing_ctrl_beam_exp       0.50
  ing_ctrl_beam_started   0.50
  ing_ctrl_beam_lost      0.50
  ing_ctrl_beam_held      0.50
  nrm_inj_valid           0.25
  nrm_inj_beat            0.25
  nrm_dec_valid           0.25
  nrm_dec_beat            0.25
  inj_dec_valid           0.25
  inj_dec_beat            0.25
  dma_cq_adm_valid        0.20
  dma_cq_adm_busy         0.20
  dec_rw_valid            0.55
  dec_rw_beat             0.55
  on_off_valid            0.30
  clu_trl_ready           0.30
  ing_ctrl_commit_ack     0.45
  m_axi_rready            0.45
  m_axi_bready            0.45
  rd_on_valid             0.60
  rd_on_beat              0.70
  rd_sch_ready            0.45
  off_mm_rd_valid         0.45
  off_mm_wr_valid         0.45
  trl_mm_rd_valid         0.45
  cli_mm_rd_valid         0.45
  cli_mm_wr_valid         0.45
  rw_ctrl_idle            0.45
  off_ctrl_idle           0.45
  trl_ctrl_idle           0.45
  inj_nrm_ready           0.55
  dec_nrm_ready           0.55
  dec_inj_ready           0.55
  off_on_ready            0.55
  trl_ctrl_block_done     0.55
  prdata                  0.55
  ctrl_all_mem_cfg        0.55
  ctrl_ing_hwm_clear      0.55
  ctrl_off_fdmt_base      0.55
  ctrl_rw_hist_base       0.55
  ctrl_rw_p1_base         0.55
  ctrl_rw_p2_base         0.55
  fdmt_ctrl_idle          0.52
  on_ctrl_idle            0.45
  be_ctrl_idle            0.60
  out_cq_candidate_ready  0.60
  out_cq_trigger_ready    0.60
  out_ing_resync_ready    0.60
  out_dma_cutout_ready    0.60
}

# Ports between sub-modules
# Units laid out sub-module by sub-module have shares on the nets between
# their parts as well, and the parent's own logic between two parts counts as
# a path through a unit. A net that a part drives from its flops through a few
# gates arrives at 30 % (25 % for a bare flop where the next stage is long),
# and a net that a part or the parent gates from such inputs in the same cycle
# leaves at 60 %. The receiving part only loads the later nets into flops.
# Names of the on-chip engine's sequencer ports are the same at both ends and
# unique in the design, so they sit in the common table.
array set arrival_share {
  inb_seq_valid           0.30
  inb_seq_blk             0.30
  ini_seq_busy            0.30
  lan_seq_busy            0.30
  hist_lan_busy           0.30
  out_seq_busy            0.30
  seq_hist_use            0.30
  seq_inb_take            0.60
  seq_inb_release         0.60
  seq_ini_start           0.60
  seq_ini_pass            0.60
  seq_lan_start           0.60
  seq_out_start           0.60
  seq_out_complete        0.60
  hist_rd_fire            0.60
}

# The other sub-module ports are keyed by the module and the port, because
# their names recur in other modules (busy, room, out_ready) or are the same at
# both ends of a path through the parent's logic (iss_trk_raise). The ring
# writer's packers and fill engine hand their beats and samples to the issue
# stage through registers. The drop, the valids, the takes and the fill
# engine's take report leave their parts from flops at 20 %. The issue stage
# and the fill engine only load them into flops, and the packer also gates its
# cancel request with the drop. The parent decodes the take report
# for the trackers, which take it at 40 %. The trackers' quiet, queued and
# leftover flags and their gap room leave their own flops, so they reach the
# packers and the gap queues at 15 % and 20 %, and the packers have the rest
# up to 60 % for their cancel request. The parent decodes that request by beam,
# and the trackers take it at 70 % into their flags and counts only, because
# their fill range loads on a queue take without it. Each tracker's valid_from leaves
# its flop at 25 %, and the issue stage compares it with the candidate of the
# sample that starts into a flop. The raise leaves at 60 %, gated by the
# memory manager's ready. The trackers only load the candidate. The parent's gap queues
# hand their heads to the trackers from flops, and their urgent request
# selects a tracker's fill flag by the head's beam, so it reaches the fill
# engine at 60 %. The head's beam goes to the fill engine straight from the
# head register at 25 %. The parent registers each
# tracker's floor, and the tracker compares its fill range with it into a
# flop, so the fill engine's hold flag leaves at 15 %. A checker output fed
# from the inputs (pack_wr_take) drives nothing in the block and gets 75 %.
# The boxcar sum stage hands its sums, scales and stage valids to the eight
# lanes straight from its registers at 25 %, because the lanes feed the sums
# and scales into their multipliers and the valids enable every product flop.
# The scheduler's rd_rw_oldest passes the top level's own logic to the ring
# writer's input of the same name, so the FDMT side is listed here.
# The memory manager hands its registered weights and halt to its read and
# write paths straight from the flops at 25 %, because the weights decide the
# arbiters' grants and the halt closes the combiners' open bursts in the same
# cycle. Each path reports its busy flag, count and error pulse from its own
# flops at 30 %, and the parent only joins the busy flags into its idle
# register.
array set unit_share {
  mfrb_fdmt_off_slot/alloc_busy           0.30
  mfrb_fdmt_off_slot/ctx_valid            0.30
  mfrb_fdmt_off_slot/alloc_valid          0.60
  mfrb_fdmt_off_iter/start_ready          0.30
  mfrb_fdmt_off_iter/read_half            0.30
  mfrb_fdmt_off_iter/last_iter            0.30
  mfrb_fdmt_off_iter/op_valid             0.30
  mfrb_fdmt_off_iter/op                   0.30
  mfrb_fdmt_off_iter/start_valid          0.60
  mfrb_fdmt_off_iter/start_half           0.60
  mfrb_fdmt_off_lanes/op_valid            0.30
  mfrb_fdmt_off_lanes/op                  0.30
  mfrb_fdmt_off_lanes/busy                0.30
  mfrb_fdmt_off_lanes/busy_store          0.30
  mfrb_fdmt_off_lanes/held                0.30
  mfrb_fdmt_off_lanes/res_valid           0.30
  mfrb_fdmt_off_lanes/res                 0.30
  mfrb_fdmt_off_lanes/out_room            0.40
  mfrb_fdmt_off_lanes/buf_rd_en           0.65
  mfrb_fdmt_off_lanes/rec_ready           0.65
  mfrb_fdmt_off_buf/rd_en                 0.65
  mfrb_fdmt_off_buf/wr_en                 0.60
  mfrb_fdmt_off_buf/wr_half               0.60
  mfrb_fdmt_off_buf/wr_addr               0.60
  mfrb_fdmt_off_buf/wr_data               0.60
  mfrb_fdmt_off_code/in_valid             0.60
  mfrb_fdmt_off_code/in_scale             0.60
  mfrb_fdmt_off_code/in_word              0.60
  mfrb_fdmt_off_write/room                0.30
  mfrb_fdmt_off_write/busy                0.30
  mfrb_fdmt_off_write/quiet               0.30
  mfrb_fdmt_off_write/code_valid          0.30
  mfrb_fdmt_off_write/code_ready          0.60
  mfrb_fdmt_off_ring/busy                 0.30
  mfrb_fdmt_off_ring/run_valid            0.30
  mfrb_fdmt_off_ring/run                  0.30
  mfrb_fdmt_off_ring/swept_pairs          0.25
  mfrb_fdmt_off_ring/ctx_valid            0.60
  mfrb_fdmt_off_ring/run_ready            0.65
  mfrb_fdmt_off_prefetch/swept_pairs      0.25
  mfrb_fdmt_off_prefetch/run_valid        0.30
  mfrb_fdmt_off_prefetch/run              0.30
  mfrb_fdmt_off_prefetch/code_valid       0.30
  mfrb_fdmt_off_prefetch/busy             0.37
  mfrb_fdmt_off_prefetch/code_ready       0.60
  mfrb_fdmt_off_prefetch/run_ready        0.65
  mfrb_fdmt_off_prefetch/rec_ready        0.65
  mfrb_fdmt_off_fifo/level                0.30
  mfrb_fdmt_off_fifo/out_valid            0.30
  mfrb_fdmt_off_fifo/out_data             0.30
  mfrb_fdmt_off_fifo/in_valid             0.60
  mfrb_fdmt_off_fifo/in_data              0.60
  mfrb_fdmt_off_fifo/out_ready            0.65
  mfrb_fdmt_on_inbuf/inb_ctrl_idle        0.35
  mfrb_fdmt_on_iter/seq_ctrl_busy         0.35
  mfrb_trial_ctx/ctx_in_room              0.30
  mfrb_trial_ctx/ctx_in_tag               0.30
  mfrb_trial_ctx/ctx_all                  0.30
  mfrb_trial_ctx/ctx_ctrl_busy            0.30
  mfrb_trial_ctx/in_ctx_alloc             0.60
  mfrb_trial_fetch/buf_iss_ready          0.30
  mfrb_trial_fetch/fetch_ctrl_busy        0.30
  mfrb_trial_fetch/fetch_ctrl_mem_busy    0.30
  mfrb_trial_fetch/iss_buf_next           0.60
  mfrb_trial_fetch/wr_fetch_mark_sent     0.60
  mfrb_trial_fetch/ctrl_plane_base        0.55
  mfrb_trial_wr/wr_iss_ready              0.30
  mfrb_trial_wr/wr_ctrl_busy              0.30
  mfrb_trial_wr/wr_ctrl_mem_busy          0.30
  mfrb_trial_wr/iss_wr_reserve            0.60
  mfrb_trial_wr/ctrl_plane_base           0.55
  mfrb_trial_stats/stat_ctrl_busy         0.30
  mfrb_trial_stats/iss_stat_valid         0.60
  mfrb_trial_stats/iss_stat_beam          0.60
  mfrb_trial_stats/iss_stat_pass          0.60
  mfrb_trial_stats/iss_stat_first         0.60
  mfrb_trial_stats/iss_stat_age           0.60
  mfrb_trial_stats/iss_stat_gap_dist      0.60
  mfrb_trial_peak/peak_out_valid          0.30
  mfrb_trial_peak/peak_out_best           0.30
  mfrb_trial_peak/peak_out_info           0.30
  mfrb_trial_peak/peak_ctrl_busy          0.30
  mfrb_trial_box/box_ctrl_busy            0.30
  mfrb_trial_box/box_peak_info            0.25
  mfrb_trial_box_sum/box_ctrl_busy        0.30
  mfrb_trial_box_sum/box_peak_info        0.25
  mfrb_trial_box_sum/sum_lane_valid_s5    0.25
  mfrb_trial_box_sum/sum_lane_valid_s6    0.25
  mfrb_trial_box_sum/sum_lane_valid_s7    0.25
  mfrb_trial_box_sum/sum_lane_sum_s5      0.25
  mfrb_trial_box_sum/sum_lane_scale_s5    0.25
  mfrb_trial_box_lane/sum_lane_valid_s5   0.25
  mfrb_trial_box_lane/sum_lane_valid_s6   0.25
  mfrb_trial_box_lane/sum_lane_valid_s7   0.25
  mfrb_trial_box_lane/sum_lane_sum_s5     0.25
  mfrb_trial_box_lane/sum_lane_scale_s5   0.25
  mfrb_trial_peak/box_peak_info           0.25
  mfrb_trial_snr/snr_ctrl_busy            0.30
  mfrb_fifo_ram/in_ready                  0.30
  mfrb_fifo_ram/out_valid                 0.30
  mfrb_fifo_ram/out_data                  0.30
  mfrb_fifo_ram/empty                     0.30
  mfrb_fifo_ram/in_valid                  0.60
  mfrb_fifo_ram/in_data                   0.60
  mfrb_fifo_ram/out_ready                 0.60
  mfrb_fifo/out_valid                     0.30
  mfrb_fifo/out_data                      0.30
  mfrb_fifo/empty                         0.30
  mfrb_fifo/in_valid                      0.60
  mfrb_fifo/in_data                       0.60
  mfrb_fifo/out_ready                     0.60
  mfrb_ring_track/trk_quiet               0.15
  mfrb_ring_track/trk_gap_room            0.20
  mfrb_ring_track/trk_fill_active         0.30
  mfrb_ring_track/trk_fill_cancel         0.30
  mfrb_ring_track/trk_overrun             0.30
  mfrb_ring_track/trk_queued              0.15
  mfrb_ring_track/trk_skip                0.15
  mfrb_ring_track/trk_hold                0.15
  mfrb_ring_track/trk_filling             0.15
  mfrb_ring_track/trk_restarts            0.15
  mfrb_ring_track/wr_trk_floor            0.15
  mfrb_ring_track/trk_fill_hold           0.15
  mfrb_ring_track/pack_trk_queue          0.30
  mfrb_ring_track/gapq_trk_take           0.45
  mfrb_ring_track/cmp_trk_done            0.45
  mfrb_ring_track/pack_trk_gap            0.45
  mfrb_ring_track/pack_trk_live           0.45
  mfrb_ring_track/pack_trk_resync         0.45
  mfrb_ring_track/pack_trk_cancel         0.70
  mfrb_ring_track/iss_trk_raise           0.70
  mfrb_ring_track/trk_valid_from          0.25
  mfrb_ring_track/fill_trk_take           0.40
  mfrb_ring_pack/trk_pack_quiet           0.15
  mfrb_ring_pack/trk_pack_gap_room        0.20
  mfrb_ring_pack/trk_pack_queued          0.15
  mfrb_ring_pack/trk_pack_hold            0.15
  mfrb_ring_pack/gapq_pack_room           0.15
  mfrb_ring_pack/pack_trk_queue           0.30
  mfrb_ring_pack/wr_pack_drop             0.20
  mfrb_ring_pack/pack_trk_beam            0.30
  mfrb_ring_pack/pack_trk_gap             0.30
  mfrb_ring_pack/pack_trk_live            0.30
  mfrb_ring_pack/pack_trk_resync          0.30
  mfrb_ring_pack/pack_wr_idle             0.30
  mfrb_ring_pack/pack_wr_buffered         0.30
  mfrb_ring_pack/pack_wr_take             0.75
  mfrb_ring_pack/pack_wr_desc             0.75
  mfrb_ring_pack/pack_iss_sample          0.30
  mfrb_ring_pack/pack_iss_valid           0.20
  mfrb_ring_pack/pack_trk_cancel          0.60
  mfrb_ring_pack/pack_trk_cancel_beam     0.60
  mfrb_ring_pack/iss_pack_pop             0.20
  mfrb_ring_fill/trk_fill_active          0.30
  mfrb_ring_fill/trk_fill_cancel          0.30
  mfrb_ring_fill/trk_fill_hold            0.15
  mfrb_ring_fill/fill_iss_entry           0.20
  mfrb_ring_fill/fill_iss_valid           0.20
  mfrb_ring_fill/fill_iss_seq             0.20
  mfrb_ring_fill/fill_trk_take            0.20
  mfrb_ring_fill/fill_wr_busy             0.30
  mfrb_ring_fill/gapq_fill_urgent         0.60
  mfrb_ring_fill/gapq_fill_urgent_beam    0.25
  mfrb_ring_gapq/trk_gapq_active          0.30
  mfrb_ring_gapq/trk_gapq_skip            0.15
  mfrb_ring_gapq/gapq_pack_room           0.15
  mfrb_ring_gapq/gapq_fill_urgent         0.60
  mfrb_ring_gapq/gapq_fill_urgent_beam    0.25
  mfrb_ring_fill/iss_fill_take            0.20
  mfrb_ring_issue/iss_wr_busy             0.30
  mfrb_ring_issue/iss_wr_pending          0.30
  mfrb_ring_issue/iss_wr_drop             0.20
  mfrb_ring_issue/iss_out_live            0.30
  mfrb_ring_issue/rw_mm_wr_valid          0.30
  mfrb_ring_issue/cmp_trk_done            0.30
  mfrb_ring_issue/cmp_trk_beam            0.30
  mfrb_ring_issue/cmp_trk_pass            0.30
  mfrb_ring_issue/iss_trk_beam            0.30
  mfrb_ring_issue/iss_trk_pass            0.30
  mfrb_ring_issue/pack_iss_sample         0.30
  mfrb_ring_issue/pack_iss_valid          0.20
  mfrb_ring_issue/fill_iss_entry          0.20
  mfrb_ring_issue/fill_iss_valid          0.20
  mfrb_ring_issue/fill_iss_seq            0.20
  mfrb_ring_issue/iss_fill_take           0.20
  mfrb_ring_issue/iss_pack_pop            0.20
  mfrb_ring_issue/iss_trk_raise           0.60
  mfrb_ring_issue/trk_iss_valid_from      0.25
  mfrb_cutout_adm/adm_busy                0.20
  mfrb_cutout_adm/adm_cq_valid            0.20
  mfrb_cutout_adm/ctrl_adm_release        0.55
  mfrb_cutout_adm/ctrl_adm_slots          0.55
  mfrb_cutout_copy/copy_idle              0.30
  mfrb_cutout_copy/queue_copy_valid       0.30
  mfrb_cutout_copy/copy_queue_ready       0.60
  mfrb_cutout_copy/out_copy_ready         0.60
  mfrb_cutout_copy/ctrl_copy_cutout_base  0.55
  mfrb_cutout_copy/ctrl_copy_hist_base    0.55
  mfrb_cutout_copy/ctrl_copy_slot_size    0.55
  mfrb_cq_fifo/out_valid                  0.30
  mfrb_cq_fifo/out_ready                  0.60
  mfrb_mm_rd/weight                       0.25
  mfrb_mm_rd/busy                         0.30
  mfrb_mm_rd/reads_outstanding            0.30
  mfrb_mm_rd/rd_err                       0.30
  mfrb_mm_wr/weight                       0.25
  mfrb_mm_wr/halt                         0.25
  mfrb_mm_wr/busy                         0.30
  mfrb_mm_wr/writes_outstanding           0.30
  mfrb_mm_wr/wr_err                       0.30
  mfrb_fdmt_off_slot/fdmt_base            0.55
  mfrb_fdmt_sched/rd_rw_oldest            0.30
  mfrb_fdmt_sched/rd_rw_oldest_valid      0.30
  mfrb_fdmt/rd_rw_oldest                  0.30
  mfrb_fdmt/rd_rw_oldest_valid            0.30
}

# The memory configuration leaves the control unit straight from its
# registers, except its lowest byte (cutout_release), which passes a release
# write through in the same cycle. Its bits from the given index up therefore
# carry the share of a bare flop, and the lowest byte keeps its share above.
array set upper_bit_share {
  ctrl_all_mem_cfg        {8 0.25}
}

# The receiving unit may assume that an input holds for 20 ps after the
# reference clock, less than the clock-to-output of the smallest flop at the
# fast corner (about 27 ps). The driving unit is held to the same 20 ps by a
# negative minimum output delay.
set hold_budget 20.0

# Create the clock once
# The flow reads this file again after clock tree synthesis to move the budgets
# onto a reference flop, and the clock must then stay propagated.
if {[llength [get_clocks -quiet clk]] == 0} {
  create_clock -name clk -period $clock_period [get_ports $clock_port]
}

# Measure the budgets from the reference flop
# Until clock tree synthesis the clock is ideal and the budgets start at the
# clock port. From then on syn/clock_reference.tcl names the register clock pin
# nearest the unit's mean clock arrival, and every port is timed from that
# pin's own arrival at each corner.
set reference_args {}
if {[info exists port_reference_pin] && $port_reference_pin ne ""} {
  set reference_args [list -reference_pin [get_pins $port_reference_pin]]
}

# Give each port the share of its net, looked up by unit and port first
proc port_share {port} {
  global arrival_share unit_share upper_bit_share default_share
  set name [regsub {\[.*$} [get_name $port] {}]
  set key [current_design]/$name
  if {[info exists unit_share($key)]} {
    return $unit_share($key)
  }
  if {[info exists upper_bit_share($name)] && [regexp {\[([0-9]+)\]$} [get_name $port] -> bit]} {
    lassign $upper_bit_share($name) low share
    if {$bit >= $low} {
      return $share
    }
  }
  if {[info exists arrival_share($name)]} {
    return $arrival_share($name)
  }
  return $default_share
}

foreach port [all_inputs -no_clocks] {
  set_input_delay -max [expr {$clock_period * [port_share $port]}] -clock clk {*}$reference_args $port
  set_input_delay -min $hold_budget -clock clk {*}$reference_args $port
}
foreach port [all_outputs] {
  set_output_delay -max [expr {$clock_period * (1.0 - [port_share $port])}] -clock clk {*}$reference_args $port
  set_output_delay -min [expr {-$hold_budget}] -clock clk {*}$reference_args $port
}
