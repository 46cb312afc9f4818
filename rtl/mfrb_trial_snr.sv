// Trial S/N normalization and companding

module mfrb_trial_snr
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic                                        ctrl_all_clear,
  input  logic                                        stat_snr_valid,
  input  trl_info_t                                   stat_snr_info,
  input  row_word_t [      TRL_LANES-1:0]             stat_snr_sample,
  input  logic      [        STATS_W-1:0]             stat_snr_mean,
  input  logic      [RECIP_PRODUCT_W-1:0]             stat_snr_recip,
  input  logic      [         LEAD_W-1:0]             stat_snr_lead,
  output logic                                        snr_box_valid,
  output trl_info_t                                   snr_box_info,
  output value_t    [      TRL_LANES-1:0]             snr_box_value,
  output logic      [      TRL_LANES-1:0][CODE_W-1:0] snr_box_code,
  output logic                                        snr_ctrl_busy
);

  localparam int unsigned DELTA_W = FDMT_WORD_W + WORD_FRAC + 1;
  localparam int unsigned RECIP_LO_W = 10;
  localparam int unsigned RECIP_HI_W = RECIP_PRODUCT_W - RECIP_LO_W;
  localparam int unsigned PART_LO_W = DELTA_W + RECIP_LO_W + 1;
  localparam int unsigned PART_HI_W = DELTA_W + RECIP_HI_W + 1;
  localparam int unsigned PRODUCT_W = DELTA_W + RECIP_PRODUCT_W + 1;
  localparam int unsigned ROUND_BASE = 16;
  localparam int unsigned SHIFT_BASE = 17;
  localparam int unsigned STAGES = 7;
  localparam logic signed [PRODUCT_W-1:0] WORD_MAX = PRODUCT_W'(32767);
  localparam logic signed [PRODUCT_W-1:0] WORD_MIN = -PRODUCT_W'(32768);

  typedef logic signed [DELTA_W-1:0] dev_t;
  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SNR_W-1:0] snr_t;

  logic [STAGES:1] valid_q;
  trl_info_t [STAGES:1] info_q;
  logic [3:1][LEAD_W-1:0] lead_q;
  logic [RECIP_PRODUCT_W-1:0] recip_s1;
  dev_t [TRL_LANES-1:0] dev_s1;
  part_lo_t [TRL_LANES-1:0] part_lo_s2;
  part_hi_t [TRL_LANES-1:0] part_hi_s2;
  product_t round_s2;
  product_t [TRL_LANES-1:0] rounded_s3;
  snr_t [TRL_LANES-1:0] word_s4;
  logic [TRL_LANES-1:0] negative_s5;
  logic [TRL_LANES-1:0][SNR_W:0] magnitude_s5;
  logic [TRL_LANES-1:0][CODE_W-1:0] code_s6;

  // Advance the stage bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], stat_snr_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (stat_snr_valid) begin
      info_q[1] <= stat_snr_info;
      lead_q[1] <= stat_snr_lead;
    end
  end

  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 3; stage++) begin : g_lead
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        lead_q[stage] <= lead_q[stage-1];
      end
    end
  end

  // Subtract the mean
  always_ff @(posedge clk) begin
    if (stat_snr_valid) begin
      recip_s1 <= stat_snr_recip;
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        dev_s1[lane] <= (DELTA_W'($signed(stat_snr_sample[lane])) <<< WORD_FRAC) -
            DELTA_W'($signed(stat_snr_mean));
      end
    end
  end

  // Multiply by the reciprocal and gain in two halves
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        part_lo_s2[lane] <= PART_LO_W'(dev_s1[lane]) * PART_LO_W'($signed(
            {1'b0, recip_s1[RECIP_LO_W-1:0]}
        ));
        part_hi_s2[lane] <= PART_HI_W'(dev_s1[lane]) * PART_HI_W'($signed(
            {1'b0, recip_s1[RECIP_PRODUCT_W-1:RECIP_LO_W]}
        ));
      end
    end
  end

  // Add the halves and the rounding bit of the row's shift in one step
  assign round_s2 = PRODUCT_W'(1) <<< (ROUND_BASE + int'(lead_q[2]));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        rounded_s3[lane] <= PRODUCT_W'(part_lo_s2[lane]) +
                            (PRODUCT_W'(part_hi_s2[lane]) <<< RECIP_LO_W) + round_s2;
      end
    end
  end

  // Shift and clamp
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        product_t shifted;
        shifted = rounded_s3[lane] >>> (SHIFT_BASE + int'(lead_q[3]));
        if (shifted > WORD_MAX) begin
          word_s4[lane] <= SNR_W'(WORD_MAX);
        end else if (shifted < WORD_MIN) begin
          word_s4[lane] <= SNR_W'(WORD_MIN);
        end else begin
          word_s4[lane] <= SNR_W'(shifted);
        end
      end
    end
  end

  // Take the magnitude, then compand and expand again
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        negative_s5[lane]  <= word_s4[lane][SNR_W-1];
        magnitude_s5[lane] <= code_magnitude(word_s4[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        code_s6[lane] <= code_encode_magnitude(negative_s5[lane], magnitude_s5[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        snr_box_value[lane] <= code_decode(code_s6[lane]);
        snr_box_code[lane]  <= code_s6[lane];
      end
    end
  end

  assign snr_box_valid = valid_q[STAGES];
  assign snr_box_info  = info_q[STAGES];
  assign snr_ctrl_busy = valid_q != '0;

endmodule
