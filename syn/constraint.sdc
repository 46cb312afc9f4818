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
# share of its drivers, so the earlier drivers keep some slack.
# The reader's beat is gated by its sample count on a wide fanout, and the
# on-chip input buffer only loads it into flops, so it arrives at 70 %.
# The ring writer takes the decimators' beats into an input buffer with a
# registered ready, so those beats arrive late and the ready keeps the default.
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
  ing_ctrl_beam_exp       0.25
  ing_ctrl_beam_started   0.25
  ing_ctrl_beam_lost      0.25
  ing_ctrl_beam_held      0.25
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
  rd_on_valid             0.45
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
  out_cq_candidate_ready  0.60
  out_cq_trigger_ready    0.60
  out_ing_resync_ready    0.60
  out_dma_cutout_ready    0.60
}

# The receiving unit may assume that an input holds for 20 ps after the clock at
# its port, less than the clock-to-output of the smallest flop at the fast
# corner (about 27 ps). The driving unit is held to the same 20 ps by a negative
# minimum output delay. Both budgets take the clock to reach every unit's clock
# port at the same time.
set hold_budget 20.0

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Give each port the share of its net
proc port_share {port} {
  global arrival_share default_share
  set name [regsub {\[.*$} [get_name $port] {}]
  if {[info exists arrival_share($name)]} {
    return $arrival_share($name)
  }
  return $default_share
}

foreach port [all_inputs -no_clocks] {
  set_input_delay -max [expr {$clock_period * [port_share $port]}] -clock clk $port
  set_input_delay -min $hold_budget -clock clk $port
}
foreach port [all_outputs] {
  set_output_delay -max [expr {$clock_period * (1.0 - [port_share $port])}] -clock clk $port
  set_output_delay -min [expr {-$hold_budget}] -clock clk $port
}
