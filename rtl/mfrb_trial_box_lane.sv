// Boxcar scaling of one lane

module mfrb_trial_box_lane
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                       clk,
  input  logic                                       sum_lane_valid_s5,
  input  logic                                       sum_lane_valid_s6,
  input  logic                                       sum_lane_valid_s7,
  input  box_sum_t [NUM_WIDTHS-1:0]                  sum_lane_sum_s5,
  input  logic     [NUM_WIDTHS-1:0][BOX_SCALE_W-1:0] sum_lane_scale_s5,
  output logic     [NUM_WIDTHS-1:0][      SNR_W-1:0] lane_box_snr_s8
);

  localparam int unsigned SCALE_SPLIT = 8;
  localparam int unsigned PART_W = BOX_SUM_W + SCALE_SPLIT + 1;
  localparam int unsigned PRODUCT_W = BOX_SUM_W + BOX_SCALE_W;
  localparam int unsigned ROUND_SHIFT = 9;
  localparam logic signed [PRODUCT_W-1:0] SNR_MAX = PRODUCT_W'(65535);

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  part_t [NUM_WIDTHS-1:0] part_lo_s6;
  part_t [NUM_WIDTHS-1:0] part_hi_s6;
  product_t [NUM_WIDTHS-1:0] rounded_s7;

  // Scale in two halves
  always_ff @(posedge clk) begin
    if (sum_lane_valid_s5) begin
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        part_lo_s6[w] <= PART_W'(sum_lane_sum_s5[w]) * PART_W'($signed(
            {1'b0, sum_lane_scale_s5[w][SCALE_SPLIT-1:0]}
        ));
        part_hi_s6[w] <= PART_W'(sum_lane_sum_s5[w]) * PART_W'($signed(
            {1'b0, sum_lane_scale_s5[w][BOX_SCALE_W-1:SCALE_SPLIT]}
        ));
      end
    end
  end

  // Add the halves with the rounding bit
  always_ff @(posedge clk) begin
    if (sum_lane_valid_s6) begin
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        rounded_s7[w] <= PRODUCT_W'(part_lo_s6[w]) + (PRODUCT_W'(part_hi_s6[w]) <<< SCALE_SPLIT) +
                         PRODUCT_W'(1 << (ROUND_SHIFT - 1));
      end
    end
  end

  // Scale to u8.8 and clamp
  always_ff @(posedge clk) begin
    if (sum_lane_valid_s7) begin
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        product_t rounded;
        rounded = rounded_s7[w] >>> ROUND_SHIFT;
        if (rounded[PRODUCT_W-1]) begin
          lane_box_snr_s8[w] <= '0;
        end else if (rounded > SNR_MAX) begin
          lane_box_snr_s8[w] <= '1;
        end else begin
          lane_box_snr_s8[w] <= SNR_W'(rounded);
        end
      end
    end
  end

endmodule
