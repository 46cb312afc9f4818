// Pass-1 and pass-2 decimators

module mfrb_decim
  import mfrb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ctrl_all_clear,
    input  logic                       nrm_dec_valid,
    input  nrm_beat_t                  nrm_dec_beat,
    output logic                       dec_nrm_ready,
    output logic      [NUM_PASSES-1:0] dec_rw_valid,
    output dec_beat_t [NUM_PASSES-1:0] dec_rw_beat,
    input  logic      [NUM_PASSES-1:0] rw_dec_ready,
    output logic                       dec_ctrl_idle
);

  localparam int unsigned TAP_DEPTH = 2;
  localparam int unsigned TAP_LEVEL_W = $clog2(TAP_DEPTH + 1);

  dec_beat_t                   pass0_beat;
  logic                        pass0_push;
  logic                        pass0_ready;
  logic      [TAP_LEVEL_W-1:0] pass0_level;
  logic                        pass0_full;
  logic                        pass0_empty;

  logic                        half_in_valid;
  logic                        half_in_ready;
  logic                        half_out_valid;
  dec_beat_t                   half_out_beat;
  logic                        half_out_ready;
  logic                        half_idle;

  logic                        pass1_push;
  logic                        pass1_ready;
  logic      [TAP_LEVEL_W-1:0] pass1_level;
  logic                        pass1_full;
  logic                        pass1_empty;

  logic                        quarter_in_valid;
  logic                        quarter_in_ready;
  logic                        quarter_idle;
  logic                        tap_unused;

  // Tag the normalized beat as pass 0
  always_comb begin
    pass0_beat.is_desc = nrm_dec_beat.is_desc;
    pass0_beat.last = nrm_dec_beat.last;
    pass0_beat.pass = PASS_W'(0);
    pass0_beat.desc = nrm_dec_beat.desc;
    pass0_beat.sample = nrm_dec_beat.sample;
  end

  // Split the input between pass 0 and the first stage
  assign dec_nrm_ready = pass0_ready && half_in_ready;
  assign pass0_push = nrm_dec_valid && half_in_ready;
  assign half_in_valid = nrm_dec_valid && pass0_ready;

  mfrb_fifo #(
      .WIDTH($bits(dec_beat_t)),
      .DEPTH(TAP_DEPTH)
  ) u_pass0_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass0_push),
      .in_ready (pass0_ready),
      .in_data  (pass0_beat),
      .out_valid(dec_rw_valid[0]),
      .out_ready(rw_dec_ready[0]),
      .out_data (dec_rw_beat[0]),
      .level    (pass0_level),
      .full     (pass0_full),
      .empty    (pass0_empty)
  );

  // Decimate pass 0 into pass 1
  mfrb_decim_pass #(
      .OUT_PASS(1)
  ) u_half (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_clear(ctrl_all_clear),
      .src_dec_valid (half_in_valid),
      .src_dec_beat  (pass0_beat),
      .dec_src_ready (half_in_ready),
      .dec_dst_valid (half_out_valid),
      .dec_dst_beat  (half_out_beat),
      .dst_dec_ready (half_out_ready),
      .dec_ctrl_idle (half_idle)
  );

  // Split pass 1 between the ring writer and the second stage
  assign half_out_ready = pass1_ready && quarter_in_ready;
  assign pass1_push = half_out_valid && quarter_in_ready;
  assign quarter_in_valid = half_out_valid && pass1_ready;

  mfrb_fifo #(
      .WIDTH($bits(dec_beat_t)),
      .DEPTH(TAP_DEPTH)
  ) u_pass1_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass1_push),
      .in_ready (pass1_ready),
      .in_data  (half_out_beat),
      .out_valid(dec_rw_valid[1]),
      .out_ready(rw_dec_ready[1]),
      .out_data (dec_rw_beat[1]),
      .level    (pass1_level),
      .full     (pass1_full),
      .empty    (pass1_empty)
  );

  // Decimate pass 1 into pass 2
  mfrb_decim_pass #(
      .OUT_PASS(2)
  ) u_quarter (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_clear(ctrl_all_clear),
      .src_dec_valid (quarter_in_valid),
      .src_dec_beat  (half_out_beat),
      .dec_src_ready (quarter_in_ready),
      .dec_dst_valid (dec_rw_valid[2]),
      .dec_dst_beat  (dec_rw_beat[2]),
      .dst_dec_ready (rw_dec_ready[2]),
      .dec_ctrl_idle (quarter_idle)
  );

  assign tap_unused = pass0_full || pass1_full || (|pass0_level) || (|pass1_level);

  assign dec_ctrl_idle = pass0_empty && pass1_empty && half_idle && quarter_idle;

endmodule
