// RFI channel statistics pipeline

module mfrb_rfi_stats
  import mfrb_pkg::*;
#(
  parameter  int unsigned STAT_HALVES = 2,
  localparam int unsigned DC_W        = STAT_W + 2,
  localparam int unsigned STAT_ADDR_W = BEAM_W + FE_BEAT_W,
  localparam int unsigned STAT_WORD_W = FE_LANES * 2 * STAT_W
) (
  input logic clk,
  input logic rst_n,
  input logic ctrl_all_clear,

  // Admitted data beat
  input  logic                      admit_stat_valid_s0,
  input  logic [   BEAM_W-1:0]      admit_stat_beam_s0,
  input  logic [FE_BEAT_W-1:0]      admit_stat_beat_s0,
  input  logic                      admit_stat_buffer_s0,
  input  logic [   BANK_W-1:0]      admit_stat_bank_s0,
  input  logic [ FE_LANES-1:0][7:0] admit_stat_byte_s0,
  input  logic                      admit_stat_seed_s0,
  input  logic [   STAT_W-1:0]      admit_stat_seed_mean_s0,
  input  logic [   STAT_W-1:0]      admit_stat_seed_scale_s0,
  output logic                      stat_admit_hazard_s0,

  // Bank fields
  input logic [ FE_LANES-1:0]             cfg_mask_s1,
  input logic [NUM_BANKS-1:0][       7:0] cfg_clip_k,
  input logic [NUM_BANKS-1:0][       3:0] cfg_mean_shift,
  input logic [NUM_BANKS-1:0][       3:0] cfg_scale_shift,
  input logic [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_min,
  input logic [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_max,
  input logic [NUM_BANKS-1:0]             cfg_clip_en,
  input logic [NUM_BANKS-1:0]             cfg_automask_en,

  // Statistics RAM
  output logic                                    stat_ram_re,
  output logic [STAT_ADDR_W-1:0]                  stat_ram_raddr,
  input  logic [STAT_HALVES-1:0][STAT_WORD_W-1:0] stat_ram_rdata,
  output logic                                    stat_ram_we,
  output logic [STAT_ADDR_W-1:0]                  stat_ram_waddr,
  output logic [STAT_WORD_W-1:0]                  stat_ram_wdata,

  // Clipped deviations to the zero-DM buffers
  output logic                             stat_zdm_valid_s5,
  output logic                             stat_zdm_buffer_s5,
  output logic [FE_BEAT_W-1:0]             stat_zdm_beat_s5,
  output logic [   BANK_W-1:0]             stat_zdm_bank_s5,
  output logic [ FE_LANES-1:0][  DC_W-1:0] stat_zdm_dev_s5,
  output logic [ FE_LANES-1:0][STAT_W-1:0] stat_zdm_scale_s5,
  output logic [ FE_LANES-1:0]             stat_zdm_masked_s5,

  output logic stat_ctrl_idle
);

  localparam int unsigned ZDM_STAGE = 5;
  localparam int unsigned SCALE_STAGE = 7;
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned NIBBLE = 4;
  localparam int unsigned PRODUCT_W = NIBBLE + STAT_W;
  localparam int unsigned LIMIT_W = 8 + STAT_W - NIBBLE;
  localparam int unsigned CMP_W = LIMIT_W + 1;
  localparam int unsigned SUM_W = DC_W + 1;
  localparam int unsigned HALF_W = $clog2(STAT_HALVES);
  localparam logic [STAT_W-1:0] STAT_MAX = '1;
  localparam logic [STAT_W-1:0] SCALE_MIN = STAT_W'(1);

  typedef struct packed {
    logic [STAT_W-1:0] scale;
    logic [STAT_W-1:0] mean;
  } stat_lane_t;

  typedef stat_lane_t [FE_LANES-1:0] stat_word_t;
  typedef logic [FE_LANES-1:0][STAT_W-1:0] lane_stat_t;
  typedef logic signed [DC_W-1:0] dev_t;
  typedef dev_t [FE_LANES-1:0] lane_dev_t;

  // Half of the last bit that a shift drops, so that the update rounds to nearest
  function automatic logic signed [DC_W-1:0] half_step(logic [3:0] shift);
    return (shift == '0) ? '0 : DC_W'(1) <<< (shift - 4'd1);
  endfunction

  // Lowest unmasked scale of a bank. A constant channel stops decaying at the
  // rounding step, so a scale at or below it counts as too low.
  function automatic logic [STAT_W-1:0] lowest_scale(logic [STAT_W-1:0] scale_min,
                                                     logic [3:0] shift);
    logic [STAT_W-1:0] above_step;
    above_step = (shift == '0) ? STAT_W'(1) : (STAT_W'(1) << (shift - 4'd1)) + STAT_W'(1);
    return (above_step > scale_min) ? above_step : scale_min;
  endfunction

  // Per-stage bookkeeping
  logic [LAST_STAGE:1] valid_q;
  logic [LAST_STAGE:1][STAT_ADDR_W-1:0] addr_q;
  logic [SCALE_STAGE:1][BANK_W-1:0] bank_q;
  logic [ZDM_STAGE:1] buffer_q;

  // Stage 1
  logic [FE_LANES-1:0][7:0] byte_s1;
  logic seed_s1;
  logic [STAT_W-1:0] seed_mean_s1;
  logic [STAT_W-1:0] seed_scale_s1;

  // Stage 2
  stat_word_t [STAT_HALVES-1:0] ram_word_s2;
  logic [HALF_W-1:0] half_s2;
  stat_word_t word_s2;
  logic seed_s2;
  logic [STAT_W-1:0] seed_mean_s2;
  logic [STAT_W-1:0] seed_scale_s2;
  logic [FE_LANES-1:0][7:0] byte_s2;
  logic [FE_LANES-1:0] mask_s2;
  logic [STAT_W-1:0] scale_low_s2;
  lane_stat_t mean_s2;
  lane_stat_t scale_s2;
  lane_dev_t dev_s2;
  logic [FE_LANES-1:0] masked_s2;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_lo_s2;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_hi_s2;

  // Stage 3
  lane_stat_t mean_s3;
  lane_stat_t scale_s3;
  lane_dev_t dev_s3;
  logic [FE_LANES-1:0] masked_s3;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_lo_s3;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_hi_s3;
  logic [FE_LANES-1:0][LIMIT_W-1:0] limit_s3;

  // Stage 4
  lane_stat_t mean_s4;
  lane_stat_t scale_s4;
  lane_dev_t dev_s4;
  logic [FE_LANES-1:0] masked_s4;
  logic [FE_LANES-1:0][LIMIT_W-1:0] limit_s4;
  lane_dev_t clip_s4;

  // Stage 5
  lane_stat_t mean_s5;
  lane_stat_t scale_s5;
  lane_dev_t clip_s5;
  logic [FE_LANES-1:0] masked_s5;
  dev_t mean_half_s5;
  lane_dev_t mean_step_s5;
  lane_dev_t magnitude_s5;

  // Stage 6
  lane_stat_t mean_s6;
  lane_stat_t scale_s6;
  logic [FE_LANES-1:0] masked_s6;
  lane_dev_t mean_step_s6;
  lane_dev_t magnitude_s6;
  lane_stat_t mean_new_s6;
  dev_t scale_half_s6;
  lane_dev_t scale_diff_s6;

  // Stage 7
  lane_stat_t mean_s7;
  lane_stat_t scale_s7;
  logic [FE_LANES-1:0] masked_s7;
  lane_stat_t mean_new_s7;
  lane_dev_t scale_diff_s7;
  lane_stat_t scale_new_s7;

  // Stage 8
  stat_word_t write_word_s8;

  // Advance the stage bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else if (admit_stat_valid_s0 || (valid_q != '0)) begin
      valid_q <= {valid_q[LAST_STAGE-1:1], admit_stat_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (admit_stat_valid_s0) begin
      addr_q[1]   <= {admit_stat_beam_s0, admit_stat_beat_s0};
      bank_q[1]   <= admit_stat_bank_s0;
      buffer_q[1] <= admit_stat_buffer_s0;
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        addr_q[stage] <= addr_q[stage-1];
      end
    end

    if (stage <= SCALE_STAGE) begin : g_bank
      always_ff @(posedge clk) begin
        if (valid_q[stage-1]) begin
          bank_q[stage] <= bank_q[stage-1];
        end
      end
    end

    if (stage <= ZDM_STAGE) begin : g_buffer
      always_ff @(posedge clk) begin
        if (valid_q[stage-1]) begin
          buffer_q[stage] <= buffer_q[stage-1];
        end
      end
    end
  end

  // Hold a beat back while its word is still being updated. This never fires
  // in the shipped configurations, where a spectrum is longer than the pipeline.
  always_comb begin
    stat_admit_hazard_s0 = 1'b0;
    for (int stage = 1; stage <= LAST_STAGE; stage++) begin
      if (valid_q[stage] && (addr_q[stage] == {admit_stat_beam_s0, admit_stat_beat_s0})) begin
        stat_admit_hazard_s0 = 1'b1;
      end
    end
  end

  // Read the statistics word
  assign stat_ram_re = admit_stat_valid_s0;
  assign stat_ram_raddr = {admit_stat_beam_s0, admit_stat_beat_s0};

  always_ff @(posedge clk) begin
    if (admit_stat_valid_s0) begin
      byte_s1 <= admit_stat_byte_s0;
      seed_s1 <= admit_stat_seed_s0;
      seed_mean_s1 <= admit_stat_seed_mean_s0;
      seed_scale_s1 <= admit_stat_seed_scale_s0;
    end
  end

  // Register both RAM halves before the half and seed selects. The macro row
  // select and the RAM clock-to-out fill the cycle on their own.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ram_word_s2 <= stat_ram_rdata;
      seed_s2 <= seed_s1;
      seed_mean_s2 <= seed_mean_s1;
      seed_scale_s2 <= seed_scale_s1;
      byte_s2 <= byte_s1;
      mask_s2 <= cfg_mask_s1;
      scale_low_s2 <= lowest_scale(cfg_scale_min[bank_q[1]], cfg_scale_shift[bank_q[1]]);
    end
  end

  // Pick the half, then seed or stored values
  assign half_s2 = addr_q[2][STAT_ADDR_W-1-:HALF_W];
  assign word_s2 = ram_word_s2[half_s2];

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_s2[lane]  = seed_s2 ? seed_mean_s2 : word_s2[lane].mean;
      scale_s2[lane] = seed_s2 ? seed_scale_s2 : word_s2[lane].scale;
    end
  end

  // Form D, the masks and the limit products
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      dev_s2[lane] = dev_t'({byte_s2[lane], 8'd0}) - dev_t'(mean_s2[lane]);
      masked_s2[lane] = mask_s2[lane] ||
                        (cfg_automask_en[bank_q[2]] &&
                         ((scale_s2[lane] < scale_low_s2) ||
                          (scale_s2[lane] > cfg_scale_max[bank_q[2]])));
      product_lo_s2[lane] = PRODUCT_W'(cfg_clip_k[bank_q[2]][NIBBLE-1:0]) * PRODUCT_W'(scale_s2[lane]);
      product_hi_s2[lane] = PRODUCT_W'(cfg_clip_k[bank_q[2]][7:NIBBLE]) * PRODUCT_W'(scale_s2[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mean_s3 <= mean_s2;
      scale_s3 <= scale_s2;
      dev_s3 <= dev_s2;
      masked_s3 <= masked_s2;
      product_lo_s3 <= product_lo_s2;
      product_hi_s3 <= product_hi_s2;
    end
  end

  // Finish the limit from the two nibble products
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      limit_s3[lane] = LIMIT_W'(product_hi_s3[lane]) + LIMIT_W'(product_lo_s3[lane] >> NIBBLE);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mean_s4 <= mean_s3;
      scale_s4 <= scale_s3;
      dev_s4 <= dev_s3;
      masked_s4 <= masked_s3;
      limit_s4 <= limit_s3;
    end
  end

  // Clip and replace masked channels
  always_comb begin
    logic signed [CMP_W-1:0] dev_wide;
    logic signed [CMP_W-1:0] limit_wide;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      dev_wide = CMP_W'($signed(dev_s4[lane]));
      limit_wide = $signed({1'b0, limit_s4[lane]});
      clip_s4[lane] = dev_s4[lane];
      if (cfg_clip_en[bank_q[4]]) begin
        if (dev_wide > limit_wide) begin
          clip_s4[lane] = DC_W'(limit_wide);
        end else if (dev_wide < -limit_wide) begin
          clip_s4[lane] = DC_W'(-limit_wide);
        end
      end
      if (masked_s4[lane]) begin
        clip_s4[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      mean_s5   <= mean_s4;
      scale_s5  <= scale_s4;
      clip_s5   <= clip_s4;
      masked_s5 <= masked_s4;
    end
  end

  // Form the rounded mean step and the magnitude
  assign mean_half_s5 = half_step(cfg_mean_shift[bank_q[5]]);

  always_comb begin
    logic signed [SUM_W-1:0] mean_round;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_round = SUM_W'($signed(clip_s5[lane])) + SUM_W'(mean_half_s5);
      mean_step_s5[lane] = DC_W'(mean_round >>> cfg_mean_shift[bank_q[5]]);
      magnitude_s5[lane] = clip_s5[lane][DC_W-1] ? -$signed(clip_s5[lane]) : clip_s5[lane];
    end
  end

  assign stat_zdm_valid_s5 = valid_q[ZDM_STAGE];
  assign stat_zdm_buffer_s5 = buffer_q[ZDM_STAGE];
  assign stat_zdm_beat_s5 = addr_q[ZDM_STAGE][FE_BEAT_W-1:0];
  assign stat_zdm_bank_s5 = bank_q[ZDM_STAGE];
  assign stat_zdm_dev_s5 = clip_s5;
  assign stat_zdm_scale_s5 = scale_s5;
  assign stat_zdm_masked_s5 = masked_s5;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      mean_s6 <= mean_s5;
      scale_s6 <= scale_s5;
      masked_s6 <= masked_s5;
      mean_step_s6 <= mean_step_s5;
      magnitude_s6 <= magnitude_s5;
    end
  end

  // Update the mean
  assign scale_half_s6 = half_step(cfg_scale_shift[bank_q[6]]);

  always_comb begin
    logic signed [SUM_W-1:0] mean_sum;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_sum = $signed({3'b000, mean_s6[lane]}) + SUM_W'($signed(mean_step_s6[lane]));
      if (mean_sum < 0) begin
        mean_new_s6[lane] = '0;
      end else if (mean_sum > $signed({3'b000, STAT_MAX})) begin
        mean_new_s6[lane] = STAT_MAX;
      end else begin
        mean_new_s6[lane] = mean_sum[STAT_W-1:0];
      end
      scale_diff_s6[lane] = magnitude_s6[lane] - dev_t'(scale_s6[lane]) + scale_half_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      mean_s7 <= mean_s6;
      scale_s7 <= scale_s6;
      masked_s7 <= masked_s6;
      mean_new_s7 <= mean_new_s6;
      scale_diff_s7 <= scale_diff_s6;
    end
  end

  // Update the scale
  always_comb begin
    logic signed [SUM_W-1:0] scale_sum;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      scale_sum = $signed({3'b000, scale_s7[lane]}) +
          SUM_W'($signed(scale_diff_s7[lane]) >>> cfg_scale_shift[bank_q[SCALE_STAGE]]);
      if (scale_sum < $signed({3'b000, SCALE_MIN})) begin
        scale_new_s7[lane] = SCALE_MIN;
      end else if (scale_sum > $signed({3'b000, STAT_MAX})) begin
        scale_new_s7[lane] = STAT_MAX;
      end else begin
        scale_new_s7[lane] = scale_sum[STAT_W-1:0];
      end
    end
  end

  // Keep the old values of a masked channel
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        write_word_s8[lane].mean  <= masked_s7[lane] ? mean_s7[lane] : mean_new_s7[lane];
        write_word_s8[lane].scale <= masked_s7[lane] ? scale_s7[lane] : scale_new_s7[lane];
      end
    end
  end

  // Write the word back
  assign stat_ram_we = valid_q[LAST_STAGE];
  assign stat_ram_waddr = addr_q[LAST_STAGE];
  assign stat_ram_wdata = STAT_WORD_W'(write_word_s8);

  assign stat_ctrl_idle = valid_q == '0;

endmodule
