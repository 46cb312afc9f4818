// Trial boxcar bank

module mfrb_trial_box
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_all_clear,
  input  logic                                                 snr_box_valid,
  input  trl_info_t                                            snr_box_info,
  input  value_t    [TRL_LANES-1:0]                            snr_box_value,
  input  logic      [ PREV_LEN-1:0][    CODE_W-1:0]            buf_box_code,
  output logic                                                 box_peak_valid,
  output trl_info_t                                            box_peak_info,
  output logic      [TRL_LANES-1:0][NUM_WIDTHS-1:0][SNR_W-1:0] box_peak_snr,
  output logic                                                 box_ctrl_busy
);

  // Sum stage to lanes
  logic                                       sum_lane_valid_s5;
  logic                                       sum_lane_valid_s6;
  logic                                       sum_lane_valid_s7;
  box_sum_t [ TRL_LANES-1:0][ NUM_WIDTHS-1:0] sum_lane_sum_s5;
  logic     [NUM_WIDTHS-1:0][BOX_SCALE_W-1:0] sum_lane_scale_s5;

  // Form the boxcar sums
  mfrb_trial_box_sum u_sum (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_clear   (ctrl_all_clear),
    .snr_box_valid    (snr_box_valid),
    .snr_box_info     (snr_box_info),
    .snr_box_value    (snr_box_value),
    .buf_box_code     (buf_box_code),
    .sum_lane_valid_s5(sum_lane_valid_s5),
    .sum_lane_valid_s6(sum_lane_valid_s6),
    .sum_lane_valid_s7(sum_lane_valid_s7),
    .sum_lane_sum_s5  (sum_lane_sum_s5),
    .sum_lane_scale_s5(sum_lane_scale_s5),
    .box_peak_valid   (box_peak_valid),
    .box_peak_info    (box_peak_info),
    .box_ctrl_busy    (box_ctrl_busy)
  );

  // Scale each lane
  for (genvar lane = 0; lane < TRL_LANES; lane++) begin : g_lane
    mfrb_trial_box_lane u_lane (
      .clk              (clk),
      .sum_lane_valid_s5(sum_lane_valid_s5),
      .sum_lane_valid_s6(sum_lane_valid_s6),
      .sum_lane_valid_s7(sum_lane_valid_s7),
      .sum_lane_sum_s5  (sum_lane_sum_s5[lane]),
      .sum_lane_scale_s5(sum_lane_scale_s5),
      .lane_box_snr_s8  (box_peak_snr[lane])
    );
  end

endmodule
