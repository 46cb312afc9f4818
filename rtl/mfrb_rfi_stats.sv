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
  input logic                      admit_stat_valid_s0,
  input logic [   BEAM_W-1:0]      admit_stat_beam_s0,
  input logic [FE_BEAT_W-1:0]      admit_stat_beat_s0,
  input logic                      admit_stat_buffer_s0,
  input logic [   BANK_W-1:0]      admit_stat_bank_s0,
  input logic [ FE_LANES-1:0][7:0] admit_stat_byte_s0,
  input logic                      admit_stat_seed_s0,
  input logic [   STAT_W-1:0]      admit_stat_seed_mean_s0,
  input logic [   STAT_W-1:0]      admit_stat_seed_scale_s0,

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
  output logic                             stat_zdm_valid_s9,
  output logic                             stat_zdm_buffer_s9,
  output logic [FE_BEAT_W-1:0]             stat_zdm_beat_s9,
  output logic [   BANK_W-1:0]             stat_zdm_bank_s9,
  output logic [ FE_LANES-1:0][  DC_W-1:0] stat_zdm_dev_s9,
  output logic [ FE_LANES-1:0][STAT_W-1:0] stat_zdm_scale_s9,
  output logic [ FE_LANES-1:0]             stat_zdm_masked_s9,

  output logic stat_ctrl_idle
);

  // The stage numbers in the signal names follow the pipelined statistics RAM,
  // which returns a word four cycles after its read.
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned READ_STAGE = 1;
  localparam int unsigned DATA_STAGE = READ_STAGE + READ_LATENCY;
  localparam int unsigned ZDM_STAGE = 9;
  localparam int unsigned SCALE_STAGE = 11;
  localparam int unsigned LAST_STAGE = 12;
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

  typedef struct packed {
    logic [FE_LANES-1:0][7:0] sample;
    logic seed;
    logic [STAT_W-1:0] seed_mean;
    logic [STAT_W-1:0] seed_scale;
  } carry_t;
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

  // Stages 1 to 5, read in flight
  carry_t [DATA_STAGE:1] carry_q;
  logic [DATA_STAGE:2][FE_LANES-1:0] mask_q;

  // Stage 6
  stat_word_t [STAT_HALVES-1:0] ram_word_s6;
  logic [HALF_W-1:0] half_s6;
  stat_word_t word_s6;
  logic seed_s6;
  logic [STAT_W-1:0] seed_mean_s6;
  logic [STAT_W-1:0] seed_scale_s6;
  logic [FE_LANES-1:0][7:0] byte_s6;
  logic [FE_LANES-1:0] mask_s6;
  logic [STAT_W-1:0] scale_low_s6;
  lane_stat_t mean_s6;
  lane_stat_t scale_s6;
  lane_dev_t dev_s6;
  logic [FE_LANES-1:0] masked_s6;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_lo_s6;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_hi_s6;

  // Stage 7
  lane_stat_t mean_s7;
  lane_stat_t scale_s7;
  lane_dev_t dev_s7;
  logic [FE_LANES-1:0] masked_s7;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_lo_s7;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_hi_s7;
  logic [FE_LANES-1:0][LIMIT_W-1:0] limit_s7;

  // Stage 8
  lane_stat_t mean_s8;
  lane_stat_t scale_s8;
  lane_dev_t dev_s8;
  logic [FE_LANES-1:0] masked_s8;
  logic [FE_LANES-1:0][LIMIT_W-1:0] limit_s8;
  lane_dev_t clip_s8;

  // Stage 9
  lane_stat_t mean_s9;
  lane_stat_t scale_s9;
  lane_dev_t clip_s9;
  logic [FE_LANES-1:0] masked_s9;
  dev_t mean_half_s9;
  lane_dev_t mean_step_s9;
  lane_dev_t magnitude_s9;

  // Stage 10
  lane_stat_t mean_s10;
  lane_stat_t scale_s10;
  logic [FE_LANES-1:0] masked_s10;
  lane_dev_t mean_step_s10;
  lane_dev_t magnitude_s10;
  lane_stat_t mean_new_s10;
  dev_t scale_half_s10;
  lane_dev_t scale_diff_s10;

  // Stage 11
  lane_stat_t mean_s11;
  lane_stat_t scale_s11;
  logic [FE_LANES-1:0] masked_s11;
  lane_stat_t mean_new_s11;
  lane_dev_t scale_diff_s11;
  lane_stat_t scale_new_s11;

  // Stage 12
  stat_word_t write_word_s12;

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

  // Beat k of a beam is read again only after the rest of its spectrum, the
  // next descriptor and k beats of the next spectrum of that beam, so at least
  // FE_BEATS + 1 cycles later. The write-back is issued LAST_STAGE - READ_STAGE
  // cycles after the read and the RAM keeps writes in order with reads, so the
  // next read sees it without forwarding or a stall.
  if (FE_BEATS + 1 <= LAST_STAGE - READ_STAGE) begin : g_distance_check
    $error("a spectrum is shorter than the statistics read-to-write distance");
  end

  // Carry the beat beside its read
  always_ff @(posedge clk) begin
    if (admit_stat_valid_s0) begin
      carry_q[1].sample <= admit_stat_byte_s0;
      carry_q[1].seed <= admit_stat_seed_s0;
      carry_q[1].seed_mean <= admit_stat_seed_mean_s0;
      carry_q[1].seed_scale <= admit_stat_seed_scale_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mask_q[2] <= cfg_mask_s1;
    end
  end

  for (genvar stage = 2; stage <= DATA_STAGE; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end

    if (stage > 2) begin : g_mask
      always_ff @(posedge clk) begin
        if (valid_q[stage-1]) begin
          mask_q[stage] <= mask_q[stage-1];
        end
      end
    end
  end

  // Read the statistics word from a register
  assign stat_ram_re = valid_q[READ_STAGE];
  assign stat_ram_raddr = addr_q[READ_STAGE];

  // Register both RAM halves before the half and seed selects
  always_ff @(posedge clk) begin
    if (valid_q[DATA_STAGE]) begin
      ram_word_s6 <= stat_ram_rdata;
      seed_s6 <= carry_q[DATA_STAGE].seed;
      seed_mean_s6 <= carry_q[DATA_STAGE].seed_mean;
      seed_scale_s6 <= carry_q[DATA_STAGE].seed_scale;
      byte_s6 <= carry_q[DATA_STAGE].sample;
      mask_s6 <= mask_q[DATA_STAGE];
      scale_low_s6 <= lowest_scale(
          cfg_scale_min[bank_q[DATA_STAGE]], cfg_scale_shift[bank_q[DATA_STAGE]]
      );
    end
  end

  // Pick the half, then seed or stored values
  assign half_s6 = addr_q[6][STAT_ADDR_W-1-:HALF_W];
  assign word_s6 = ram_word_s6[half_s6];

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_s6[lane]  = seed_s6 ? seed_mean_s6 : word_s6[lane].mean;
      scale_s6[lane] = seed_s6 ? seed_scale_s6 : word_s6[lane].scale;
    end
  end

  // Form D, the masks and the limit products
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      dev_s6[lane] = dev_t'({byte_s6[lane], 8'd0}) - dev_t'(mean_s6[lane]);
      masked_s6[lane] = mask_s6[lane] ||
                        (cfg_automask_en[bank_q[6]] &&
                         ((scale_s6[lane] < scale_low_s6) ||
                          (scale_s6[lane] > cfg_scale_max[bank_q[6]])));
      product_lo_s6[lane] = PRODUCT_W'(cfg_clip_k[bank_q[6]][NIBBLE-1:0]) * PRODUCT_W'(scale_s6[lane]);
      product_hi_s6[lane] = PRODUCT_W'(cfg_clip_k[bank_q[6]][7:NIBBLE]) * PRODUCT_W'(scale_s6[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      mean_s7 <= mean_s6;
      scale_s7 <= scale_s6;
      dev_s7 <= dev_s6;
      masked_s7 <= masked_s6;
      product_lo_s7 <= product_lo_s6;
      product_hi_s7 <= product_hi_s6;
    end
  end

  // Finish the limit from the two nibble products
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      limit_s7[lane] = LIMIT_W'(product_hi_s7[lane]) + LIMIT_W'(product_lo_s7[lane] >> NIBBLE);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      mean_s8 <= mean_s7;
      scale_s8 <= scale_s7;
      dev_s8 <= dev_s7;
      masked_s8 <= masked_s7;
      limit_s8 <= limit_s7;
    end
  end

  // Clip and replace masked channels
  always_comb begin
    logic signed [CMP_W-1:0] dev_wide;
    logic signed [CMP_W-1:0] limit_wide;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      dev_wide = CMP_W'($signed(dev_s8[lane]));
      limit_wide = $signed({1'b0, limit_s8[lane]});
      clip_s8[lane] = dev_s8[lane];
      if (cfg_clip_en[bank_q[8]]) begin
        if (dev_wide > limit_wide) begin
          clip_s8[lane] = DC_W'(limit_wide);
        end else if (dev_wide < -limit_wide) begin
          clip_s8[lane] = DC_W'(-limit_wide);
        end
      end
      if (masked_s8[lane]) begin
        clip_s8[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      mean_s9   <= mean_s8;
      scale_s9  <= scale_s8;
      clip_s9   <= clip_s8;
      masked_s9 <= masked_s8;
    end
  end

  // Form the rounded mean step and the magnitude
  assign mean_half_s9 = half_step(cfg_mean_shift[bank_q[9]]);

  always_comb begin
    logic signed [SUM_W-1:0] mean_round;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_round = SUM_W'($signed(clip_s9[lane])) + SUM_W'(mean_half_s9);
      mean_step_s9[lane] = DC_W'(mean_round >>> cfg_mean_shift[bank_q[9]]);
      magnitude_s9[lane] = clip_s9[lane][DC_W-1] ? -$signed(clip_s9[lane]) : clip_s9[lane];
    end
  end

  assign stat_zdm_valid_s9 = valid_q[ZDM_STAGE];
  assign stat_zdm_buffer_s9 = buffer_q[ZDM_STAGE];
  assign stat_zdm_beat_s9 = addr_q[ZDM_STAGE][FE_BEAT_W-1:0];
  assign stat_zdm_bank_s9 = bank_q[ZDM_STAGE];
  assign stat_zdm_dev_s9 = clip_s9;
  assign stat_zdm_scale_s9 = scale_s9;
  assign stat_zdm_masked_s9 = masked_s9;

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      mean_s10 <= mean_s9;
      scale_s10 <= scale_s9;
      masked_s10 <= masked_s9;
      mean_step_s10 <= mean_step_s9;
      magnitude_s10 <= magnitude_s9;
    end
  end

  // Update the mean
  assign scale_half_s10 = half_step(cfg_scale_shift[bank_q[10]]);

  always_comb begin
    logic signed [SUM_W-1:0] mean_sum;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      mean_sum = $signed({3'b000, mean_s10[lane]}) + SUM_W'($signed(mean_step_s10[lane]));
      if (mean_sum < 0) begin
        mean_new_s10[lane] = '0;
      end else if (mean_sum > $signed({3'b000, STAT_MAX})) begin
        mean_new_s10[lane] = STAT_MAX;
      end else begin
        mean_new_s10[lane] = mean_sum[STAT_W-1:0];
      end
      scale_diff_s10[lane] = magnitude_s10[lane] - dev_t'(scale_s10[lane]) + scale_half_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      mean_s11 <= mean_s10;
      scale_s11 <= scale_s10;
      masked_s11 <= masked_s10;
      mean_new_s11 <= mean_new_s10;
      scale_diff_s11 <= scale_diff_s10;
    end
  end

  // Update the scale
  always_comb begin
    logic signed [SUM_W-1:0] scale_sum;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      scale_sum = $signed({3'b000, scale_s11[lane]}) +
          SUM_W'($signed(scale_diff_s11[lane]) >>> cfg_scale_shift[bank_q[SCALE_STAGE]]);
      if (scale_sum < $signed({3'b000, SCALE_MIN})) begin
        scale_new_s11[lane] = SCALE_MIN;
      end else if (scale_sum > $signed({3'b000, STAT_MAX})) begin
        scale_new_s11[lane] = STAT_MAX;
      end else begin
        scale_new_s11[lane] = scale_sum[STAT_W-1:0];
      end
    end
  end

  // Keep the old values of a masked channel
  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        write_word_s12[lane].mean  <= masked_s11[lane] ? mean_s11[lane] : mean_new_s11[lane];
        write_word_s12[lane].scale <= masked_s11[lane] ? scale_s11[lane] : scale_new_s11[lane];
      end
    end
  end

  // Write the word back
  assign stat_ram_we = valid_q[LAST_STAGE];
  assign stat_ram_waddr = addr_q[LAST_STAGE];
  assign stat_ram_wdata = STAT_WORD_W'(write_word_s12);

  assign stat_ctrl_idle = valid_q == '0;

endmodule
