// On-chip FDMT engine

module mfrb_fdmt_on
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                ctrl_all_halt,
  input  logic                ctrl_all_clear,
  input  logic                rd_on_valid,
  input  fdmt_in_beat_t       rd_on_beat,
  output logic                on_rd_ready,
  output logic                on_off_valid,
  output fdmt_row_t           on_off_row,
  input  logic                off_on_ready,
  output logic                on_ctrl_block_busy,
  output logic          [3:0] on_ctrl_iteration,
  output logic                on_ctrl_idle
);

  // Check that the configuration and table packages agree
  if ((TAB_BEAMS < NUM_BEAMS) || (TAB_CHANNELS != NUM_CHANNELS) || (TAB_DELAYS != NUM_DELAYS)) begin : g_tab_check
    $error("mfrb_fdmt_on: table package does not match the configuration");
  end
  if ((NUM_CHANNELS % (AXI_DATA_W / IN_SAMPLE_W)) != 0) begin : g_beat_check
    $error("mfrb_fdmt_on: channel count must fill whole input beats");
  end

  logic                                        inb_seq_valid;
  fdmt_blk_t                                   inb_seq_blk;
  logic                                        inb_seq_half;
  logic                                        seq_inb_take;
  logic                                        seq_inb_release;
  logic                                        inb_ctrl_idle;
  logic                                        ini_inb_re;
  logic      [  IN_BEAT_W-1:0]                 ini_inb_beat;
  logic      [ IN_SAMPLES-1:0][AXI_DATA_W-1:0] inb_ini_rdata;

  logic                                        seq_ini_start;
  logic      [     PASS_W-1:0]                 seq_ini_pass;
  logic                                        ini_seq_busy;
  buf_wr_t   [  BUF_PORTS-1:0]                 ini_buf_wr;

  logic                                        seq_lan_start;
  logic                                        seq_lan_valid_s1;
  pair_t                                       seq_lan_pair_s1;
  logic                                        lan_seq_busy;
  buf_rd_t   [  BUF_PORTS-1:0]                 lan_buf_rd;
  row_t      [  BUF_PORTS-1:0]                 buf_lan_rdata;
  buf_wr_t   [  BUF_PORTS-1:0]                 lan_buf_wr;
  logic      [            1:0][     POS_W-1:0] lan_out_written;

  logic      [     BEAM_W-1:0]                 seq_hist_beam;
  logic                                        seq_hist_use;
  row_t      [            1:0]                 hist_lan_field_s6;
  logic      [            1:0][     LAG_W-1:0] hist_lan_lag_s6;
  row_t      [            1:0]                 lan_hist_row_s6;
  logic                                        hist_lan_busy;
  logic                                        hist_lan_valid_s1;
  pair_t                                       hist_lan_pair_s1;
  logic                                        hist_rd_fire;
  logic      [HIST_ADDR_W-1:0]                 hist_rd_addr;
  logic      [    HIST_RW_W:0]                 hist_rd_words;
  logic                                        hist_wr_fire;
  logic      [HIST_ADDR_W-1:0]                 hist_wr_addr;
  logic      [    HIST_RW_W:0]                 hist_wr_words;

  logic                                        seq_buf_wr_half;
  logic                                        seq_buf_rd_half;
  buf_rd_t   [  BUF_PORTS-1:0]                 out_buf_rd;
  row_t      [  BUF_PORTS-1:0]                 buf_out_rdata;

  logic                                        seq_out_start;
  fdmt_blk_t                                   seq_out_blk;
  logic                                        seq_out_complete;
  logic                                        out_seq_busy;
  logic                                        seq_ctrl_busy;
  logic      [            3:0]                 seq_ctrl_iteration;
  logic                                        halt_unused;
  logic                                        hist_events_unused;

  // Halt has no effect here because the engine starts no memory work, and a
  // block already taken must finish for the unit to report idle.
  assign halt_unused = ctrl_all_halt ^ inb_seq_half;

  // History events are watched by the bound checker only
  assign hist_events_unused = ^{hist_rd_fire, hist_rd_addr, hist_rd_words, hist_wr_fire, hist_wr_addr,
                                hist_wr_words};

  mfrb_fdmt_on_inbuf u_inbuf (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_all_clear (ctrl_all_clear),
    .rd_on_valid    (rd_on_valid),
    .rd_on_beat     (rd_on_beat),
    .on_rd_ready    (on_rd_ready),
    .inb_seq_valid  (inb_seq_valid),
    .inb_seq_blk    (inb_seq_blk),
    .inb_seq_half   (inb_seq_half),
    .seq_inb_take   (seq_inb_take),
    .seq_inb_release(seq_inb_release),
    .ini_inb_re     (ini_inb_re),
    .ini_inb_beat   (ini_inb_beat),
    .inb_ini_rdata  (inb_ini_rdata),
    .inb_ctrl_idle  (inb_ctrl_idle)
  );

  mfrb_fdmt_on_iter u_iter (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .inb_seq_valid     (inb_seq_valid),
    .inb_seq_blk       (inb_seq_blk),
    .seq_inb_take      (seq_inb_take),
    .seq_inb_release   (seq_inb_release),
    .seq_ini_start     (seq_ini_start),
    .seq_ini_pass      (seq_ini_pass),
    .ini_seq_busy      (ini_seq_busy),
    .seq_lan_start     (seq_lan_start),
    .seq_lan_valid_s1  (seq_lan_valid_s1),
    .seq_lan_pair_s1   (seq_lan_pair_s1),
    .lan_seq_busy      (lan_seq_busy),
    .hist_lan_busy     (hist_lan_busy),
    .seq_hist_beam     (seq_hist_beam),
    .seq_hist_use      (seq_hist_use),
    .seq_buf_wr_half   (seq_buf_wr_half),
    .seq_buf_rd_half   (seq_buf_rd_half),
    .seq_out_start     (seq_out_start),
    .seq_out_blk       (seq_out_blk),
    .seq_out_complete  (seq_out_complete),
    .out_seq_busy      (out_seq_busy),
    .seq_ctrl_iteration(seq_ctrl_iteration),
    .seq_ctrl_busy     (seq_ctrl_busy)
  );

  mfrb_fdmt_on_init u_init (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .seq_ini_start (seq_ini_start),
    .seq_ini_pass  (seq_ini_pass),
    .ini_seq_busy  (ini_seq_busy),
    .ini_inb_re    (ini_inb_re),
    .ini_inb_beat  (ini_inb_beat),
    .inb_ini_rdata (inb_ini_rdata),
    .ini_buf_wr    (ini_buf_wr)
  );

  mfrb_fdmt_on_lanes u_lanes (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_all_clear       (ctrl_all_clear),
    .seq_lan_start        (seq_lan_start),
    .seq_lan_lead_valid_s1(seq_lan_valid_s1),
    .seq_lan_lead_pair_s1 (seq_lan_pair_s1),
    .seq_lan_valid_s1     (hist_lan_valid_s1),
    .seq_lan_pair_s1      (hist_lan_pair_s1),
    .lan_buf_rd           (lan_buf_rd),
    .buf_lan_rdata        (buf_lan_rdata),
    .hist_lan_field_s6    (hist_lan_field_s6),
    .hist_lan_lag_s6      (hist_lan_lag_s6),
    .lan_hist_row_s6      (lan_hist_row_s6),
    .lan_buf_wr           (lan_buf_wr),
    .lan_out_written      (lan_out_written),
    .lan_seq_busy         (lan_seq_busy)
  );

  mfrb_fdmt_on_hist u_hist (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_clear   (ctrl_all_clear),
    .seq_hist_beam    (seq_hist_beam),
    .seq_hist_use     (seq_hist_use),
    .seq_hist_valid_s1(seq_lan_valid_s1),
    .seq_hist_pair_s1 (seq_lan_pair_s1),
    .hist_lan_valid_s1(hist_lan_valid_s1),
    .hist_lan_pair_s1 (hist_lan_pair_s1),
    .hist_lan_field_s6(hist_lan_field_s6),
    .hist_lan_lag_s6  (hist_lan_lag_s6),
    .lan_hist_row_s6  (lan_hist_row_s6),
    .hist_rd_fire     (hist_rd_fire),
    .hist_rd_addr     (hist_rd_addr),
    .hist_rd_words    (hist_rd_words),
    .hist_wr_fire     (hist_wr_fire),
    .hist_wr_addr     (hist_wr_addr),
    .hist_wr_words    (hist_wr_words),
    .hist_lan_busy    (hist_lan_busy)
  );

  mfrb_fdmt_on_buf u_buf (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_buf_wr_half(seq_buf_wr_half),
    .seq_buf_rd_half(seq_buf_rd_half),
    .ini_buf_wr     (ini_buf_wr),
    .lan_buf_wr     (lan_buf_wr),
    .lan_buf_rd     (lan_buf_rd),
    .buf_lan_rdata  (buf_lan_rdata),
    .out_buf_rd     (out_buf_rd),
    .buf_out_rdata  (buf_out_rdata)
  );

  mfrb_fdmt_on_out u_out (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .seq_out_start   (seq_out_start),
    .seq_out_blk     (seq_out_blk),
    .seq_out_complete(seq_out_complete),
    .lan_out_written (lan_out_written),
    .out_buf_rd      (out_buf_rd),
    .buf_out_rdata   (buf_out_rdata),
    .on_off_valid    (on_off_valid),
    .on_off_row      (on_off_row),
    .off_on_ready    (off_on_ready),
    .out_seq_busy    (out_seq_busy)
  );

  assign on_ctrl_block_busy = seq_ctrl_busy;
  assign on_ctrl_iteration = seq_ctrl_iteration;
  assign on_ctrl_idle = !seq_ctrl_busy && inb_ctrl_idle && !out_seq_busy && !ini_seq_busy &&
                        !lan_seq_busy && !hist_lan_busy;

endmodule
