// Trial row statistics

module mfrb_trial_stats
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
  import mfrb_box_tab_pkg::SEED_WAIT;
  import mfrb_box_tab_pkg::GAP_SPAN;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            ctrl_all_clear,
  input  logic                            iss_stat_valid,
  input  trl_row_t                        iss_stat_row,
  input  logic      [         BEAM_W-1:0] iss_stat_beam,
  input  logic      [         PASS_W-1:0] iss_stat_pass,
  input  logic                            iss_stat_first,
  input  logic      [          AGE_W-1:0] iss_stat_age,
  input  logic      [     GAP_DIST_W-1:0] iss_stat_gap_dist,
  output logic                            stat_snr_valid,
  output trl_info_t                       stat_snr_info,
  output row_word_t [      TRL_LANES-1:0] stat_snr_sample,
  output logic      [        STATS_W-1:0] stat_snr_mean,
  output logic      [RECIP_PRODUCT_W-1:0] stat_snr_recip,
  output logic      [         LEAD_W-1:0] stat_snr_lead,
  output logic                            stat_ctrl_busy
);

  localparam int unsigned STAT_WORD_W = $bits(group_state_e) + HOLD_W + 2 * STATS_W;
  localparam int unsigned STAT_DEPTH = NUM_BEAMS * NUM_TRIALS;
  localparam int unsigned STAT_ADDR_W = $clog2(STAT_DEPTH);
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned ABS_W = FDMT_WORD_W + 1;
  localparam int unsigned TOTAL_W = ABS_W + $clog2(BLOCK_LEN);
  localparam int unsigned SUM_TOTAL_W = FDMT_WORD_W + $clog2(BLOCK_LEN);
  localparam int unsigned RECIP_W = 10;
  localparam int unsigned MANTISSA_W = 8;
  localparam int unsigned INDEX_W = MANTISSA_W - 1;
  localparam int unsigned DELTA_W = FDMT_WORD_W + WORD_FRAC + 1;
  localparam int unsigned LIMIT_W = STATS_W + 2;
  localparam int unsigned CLIP_W = LIMIT_W + 1;
  localparam int unsigned BEAT_SUM_W = CLIP_W + LANE_W;
  localparam int unsigned ROW_SUM_W = CLIP_W + SAMPLE_W + 1;
  localparam int unsigned UPDATE_W = ROW_SUM_W + 2;
  localparam int unsigned COUNT_W = SAMPLE_W + 1;
  localparam int unsigned FACTOR_W = COUNT_W + 2;
  localparam int unsigned PRODUCT_W = STATS_W + FACTOR_W;
  localparam int unsigned SUM_STAGE = 4;
  localparam int unsigned READ_STAGE = 7;
  localparam int unsigned KEY_STAGE = 12;
  localparam int unsigned LAST_ROW_STAGE = KEY_STAGE + TRL_BEATS - 1;
  localparam int unsigned UPDATE_STAGES = 9;
  localparam int unsigned NEXT_W = STATS_W + 4;
  localparam logic signed [NEXT_W-1:0] MEAN_MAX = NEXT_W'(32767);
  localparam logic signed [NEXT_W-1:0] MEAN_MIN = -NEXT_W'(32768);
  localparam logic signed [NEXT_W-1:0] SCALE_MAX = NEXT_W'(65535);
  localparam logic signed [NEXT_W-1:0] SCALE_MIN = NEXT_W'(SCALE_FLOOR);
  localparam logic signed [SUM_TOTAL_W-1:0] SEED_MEAN_MAX = SUM_TOTAL_W'(32767);
  localparam logic signed [SUM_TOTAL_W-1:0] SEED_MEAN_MIN = -SUM_TOTAL_W'(32768);

  typedef logic signed [DELTA_W-1:0] dev_t;
  typedef logic signed [CLIP_W-1:0] clip_t;
  typedef logic signed [BEAT_SUM_W-1:0] beat_sum_t;
  typedef logic signed [UPDATE_W-1:0] update_t;
  typedef logic signed [NEXT_W-1:0] next_t;
  typedef logic signed [SUM_TOTAL_W-1:0] seed_sum_t;
  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // What a row block does with its statistics
  typedef enum logic [1:0] {
    ROW_WAIT  = 2'd0,
    ROW_SEED  = 2'd1,
    ROW_WARM  = 2'd2,
    ROW_VALID = 2'd3
  } row_mode_e;

  // Row carried down the key chain
  typedef struct packed {
    trl_info_t info;
    logic [BEAM_W-1:0] beam;
    logic [RING_W-1:0] slot;
    logic fresh;
    logic waiting;
    logic gapped;
    row_mode_e mode;
    logic [WARM_W-1:0] warm;
    logic [HOLD_W-1:0] hold;
    logic [STATS_W-1:0] mean;
    logic [STATS_W-1:0] scale;
    logic [LEAD_W-1:0] lead;
    logic [INDEX_W-1:0] index;
    logic [RECIP_W-1:0] recip;
    logic [RECIP_PRODUCT_W-1:0] part_hi;
    logic [RECIP_PRODUCT_W-1:0] part_lo;
    logic [RECIP_PRODUCT_W-1:0] recip_gain;
  } key_t;

  // Beat carried down the update chain
  typedef struct packed {
    trl_info_t info;
    logic [BEAM_W-1:0] beam;
    logic gapped;
    row_mode_e mode;
    logic [WARM_W-1:0] warm;
    logic [HOLD_W-1:0] hold;
    logic [STATS_W-1:0] mean;
    logic [STATS_W-1:0] scale;
  } upd_t;

  logic [LAST_ROW_STAGE:1] row_valid_q;
  key_t [KEY_STAGE:1] key_q;
  logic [RING_W-1:0] ring_ptr_q;
  logic [RING_DEPTH-1:0][BLOCK_LEN-1:0][FDMT_WORD_W-1:0] ring_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] seen_q;
  logic waiting_s0;
  logic gapped_s0;

  logic [STAT_ADDR_W-1:0] stat_raddr;
  logic [STAT_WORD_W-1:0] stat_word_s7;
  logic ram_busy;
  group_state_e group_state_s7;
  row_mode_e mode_s7;
  logic stat_we;
  logic [STAT_ADDR_W-1:0] stat_waddr;
  logic [STAT_WORD_W-1:0] stat_wdata;

  logic [BLOCK_LEN/2-1:0][ABS_W:0] abs_pair_s1;
  logic [BLOCK_LEN/2-1:0][ABS_W:0] abs_pair_s2;
  logic [BLOCK_LEN/8-1:0][ABS_W+2:0] abs_quad_s2;
  logic [BLOCK_LEN/8-1:0][ABS_W+2:0] abs_quad_s3;
  logic [TOTAL_W-1:0] abs_total_s3;
  seed_sum_t [BLOCK_LEN/2-1:0] sum_pair_s1;
  seed_sum_t [BLOCK_LEN/2-1:0] sum_pair_s2;
  seed_sum_t [BLOCK_LEN/8-1:0] sum_quad_s2;
  seed_sum_t [BLOCK_LEN/8-1:0] sum_quad_s3;
  seed_sum_t sum_total_s3;
  logic [TOTAL_W-1:0] abs_total_s4;
  seed_sum_t sum_total_s4;
  seed_sum_t seed_half_s4;
  logic [STATS_W-1:0] seed_mean_s4;
  logic [STATS_W-1:0] seed_scale_s4;
  logic [READ_STAGE:SUM_STAGE+1][STATS_W-1:0] seed_mean_q;
  logic [READ_STAGE:SUM_STAGE+1][STATS_W-1:0] seed_scale_q;
  key_t key_row_s7;
  key_t key_s8;

  logic beat_go;
  logic [TRL_BEAT_W-1:0] beat_index;
  // verilator lint_off UNUSEDSIGNAL
  // Only the fields that the beats need are taken from the row key.
  key_t key_beat;
  // verilator lint_on UNUSEDSIGNAL

  logic [UPDATE_STAGES:1] upd_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // Each stage reads only the fields it needs.
  upd_t [UPDATE_STAGES:1] upd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic upd_last;
  dev_t [TRL_LANES-1:0] dev_u2;
  clip_t [TRL_LANES-1:0] clip_u2;
  logic [TRL_LANES-1:0][CLIP_W-2:0] mag_u2;
  logic [TRL_LANES-1:0] over_u2;
  logic [TRL_LANES-1:0] beyond_u2;
  clip_t [TRL_LANES-1:0] clip_u3;
  logic [TRL_LANES-1:0][CLIP_W-2:0] mag_u3;
  logic [TRL_LANES-1:0] over_u3;
  logic [TRL_LANES-1:0] beyond_u3;
  beat_sum_t [1:0] clip_sum_u3;
  logic [1:0][BEAT_SUM_W-1:0] mag_sum_u3;
  logic [LANE_W:0] over_count_u3;
  logic [LANE_W:0] beyond_count_u3;
  beat_sum_t [1:0] clip_sum_u4;
  logic [1:0][BEAT_SUM_W-1:0] mag_sum_u4;
  logic [LANE_W:0] over_count_u4;
  logic [LANE_W:0] beyond_count_u4;
  logic signed [ROW_SUM_W-1:0] clip_acc_q;
  logic [ROW_SUM_W-1:0] mag_acc_q;
  logic [COUNT_W-1:0] over_acc_q;
  logic [COUNT_W-1:0] beyond_acc_q;
  logic [LEAD_W-1:0] warm_shift_u5;
  // verilator lint_off UNUSEDSIGNAL
  // A warm step reaches four scales, so it needs 20 bits and the upper bits
  // only repeat the sign.
  update_t mean_step_u5;
  update_t scale_step_u5;
  // verilator lint_on UNUSEDSIGNAL
  logic wide_u5;
  factor_t factor_u5;
  next_t mean_step_q;
  next_t warm_step_q;
  factor_t factor_q;
  logic disturbed_q;
  next_t mean_limited_u6;
  product_t product_u6;
  next_t mean_limited_q;
  next_t warm_step_u6_q;
  product_t product_q;
  logic disturbed_u6_q;
  // verilator lint_off UNUSEDSIGNAL
  // The rounded quantile step lies within -27 and 37 sixteenths of 65,535
  // over 512, so its upper bits only repeat the sign.
  product_t quant_step_u7;
  // verilator lint_on UNUSEDSIGNAL
  next_t scale_step_u7;
  logic [HOLD_W-1:0] hold_next_u7;
  next_t mean_next_u7;
  next_t scale_step_q;
  logic [HOLD_W-1:0] hold_next_q;
  next_t mean_next_q;
  next_t scale_next_u8;
  next_t scale_next_q;
  next_t mean_final_q;
  logic [HOLD_W-1:0] hold_final_q;
  logic [STATS_W-1:0] mean_write;
  logic [STATS_W-1:0] scale_write;
  logic [HOLD_W-1:0] hold_write;
  group_state_e group_state_next;

  // Check the gain that the shifts below implement
  if (SNR_GAIN != 817) begin : g_gain_check
    $error("mfrb_trial_stats multiplies by a fixed SNR_GAIN");
  end

  // Check the warm states against the warm length
  if (TRIAL_WARM_BLOCKS != 4) begin : g_warm_check
    $error("group_state_e holds exactly four warm states");
  end

  // Row statistics SRAM, one word a row holding the group state, the hold
  // count, M and S. The read is registered at issue, because the issue
  // decision would otherwise reach every macro's address pins.
  assign stat_raddr = STAT_ADDR_W'({iss_stat_beam, iss_stat_row.row[TRIAL_W-1:0]});

  mfrb_trial_stats_ram #(
    .DEPTH(STAT_DEPTH),
    .WIDTH(STAT_WORD_W)
  ) u_ram (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .stat_ram_read (iss_stat_valid),
    .stat_ram_raddr(stat_raddr),
    .stat_ram_write(stat_we),
    .stat_ram_waddr(stat_waddr),
    .stat_ram_wdata(stat_wdata),
    .ram_stat_rdata(stat_word_s7),
    .ram_stat_busy (ram_busy)
  );

  // Advance the row chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      row_valid_q <= '0;
    end else begin
      row_valid_q <= {row_valid_q[LAST_ROW_STAGE-1:1], iss_stat_valid};
    end
  end

  // Keep the samples of the last four rows. Rows are issued at least four
  // cycles apart, so a slot is rewritten no earlier than the cycle after
  // the last beat of its row has read it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_ptr_q <= '0;
    end else if (ctrl_all_clear) begin
      ring_ptr_q <= '0;
    end else if (iss_stat_valid) begin
      ring_ptr_q <= ring_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_stat_valid) begin
      ring_q[ring_ptr_q] <= iss_stat_row.sample;
    end
  end

  // Mark the beams and passes whose stored words are current. A clear or a
  // reset leaves the SRAM as it was, so until a block of the beam and pass
  // has written every row, its rows read as EMPTY. Every block writes every
  // row of its pass, which also covers a first block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (ctrl_all_clear) begin
      seen_q <= '0;
    end else if (iss_stat_valid && iss_stat_row.last) begin
      seen_q[iss_stat_beam][iss_stat_pass] <= 1'b1;
    end
  end

  // Compare the blocks since the epoch with the group's seed wait, and the
  // last missing sample with the group's span
  assign waiting_s0 = 32'(iss_stat_age) < SEED_WAIT[iss_stat_row.row[TRIAL_W-1:GROUP_ROW_W]];
  assign gapped_s0  = 32'(iss_stat_gap_dist) < GAP_SPAN[iss_stat_row.row[TRIAL_W-1:GROUP_ROW_W]];

  // Start the row key. Its mode and quiet bit follow from the stored group
  // state when the word arrives.
  always_ff @(posedge clk) begin
    if (iss_stat_valid) begin
      key_q[1] <= '{
          info: '{
              tag: iss_stat_row.tag,
              row: iss_stat_row.row,
              last: iss_stat_row.last,
              quiet: 1'b1,
              beat: '0
          },
          beam: iss_stat_beam,
          slot: ring_ptr_q,
          fresh: iss_stat_first || !seen_q[iss_stat_beam][iss_stat_pass],
          waiting: waiting_s0,
          gapped: gapped_s0,
          mode: ROW_WAIT,
          default: '0
      };
    end
  end

  // Sum the words and their magnitudes for a seed. A magnitude is taken as
  // the word with its bits flipped by the sign, plus the sign, so a pair
  // needs one adder.
  always_comb begin
    for (int pair = 0; pair < BLOCK_LEN / 2; pair++) begin
      row_word_t first_word;
      row_word_t second_word;
      logic [ABS_W-1:0] first_flip;
      logic [ABS_W-1:0] second_flip;
      first_word = $signed(ring_q[key_q[1].slot][2*pair]);
      second_word = $signed(ring_q[key_q[1].slot][2*pair+1]);
      first_flip = ABS_W'(first_word) ^ {ABS_W{first_word[FDMT_WORD_W-1]}};
      second_flip = ABS_W'(second_word) ^ {ABS_W{second_word[FDMT_WORD_W-1]}};
      abs_pair_s1[pair] = (ABS_W + 1)'(first_flip) + (ABS_W + 1)'(second_flip) +
                          (ABS_W + 1)'(first_word[FDMT_WORD_W-1]) +
                          (ABS_W + 1)'(second_word[FDMT_WORD_W-1]);
      sum_pair_s1[pair] = SUM_TOTAL_W'(first_word) + SUM_TOTAL_W'(second_word);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[1]) begin
      key_q[2] <= key_q[1];
      abs_pair_s2 <= abs_pair_s1;
      sum_pair_s2 <= sum_pair_s1;
    end
  end

  always_comb begin
    for (int quad = 0; quad < BLOCK_LEN / 8; quad++) begin
      abs_quad_s2[quad] = (ABS_W + 3)'(abs_pair_s2[4*quad]) + (ABS_W + 3)'(abs_pair_s2[4*quad+1]) +
                          (ABS_W + 3)'(abs_pair_s2[4*quad+2]) + (ABS_W + 3)'(abs_pair_s2[4*quad+3]);
      sum_quad_s2[quad] = sum_pair_s2[4*quad] + sum_pair_s2[4*quad+1] + sum_pair_s2[4*quad+2] +
                          sum_pair_s2[4*quad+3] + seed_sum_t'(quad == 0);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[2]) begin
      key_q[3] <= key_q[2];
      abs_quad_s3 <= abs_quad_s2;
      sum_quad_s3 <= sum_quad_s2;
    end
  end

  // Total the sums
  always_comb begin
    abs_total_s3 = '0;
    sum_total_s3 = '0;
    for (int quad = 0; quad < BLOCK_LEN / 8; quad++) begin
      abs_total_s3 = abs_total_s3 + TOTAL_W'(abs_quad_s3[quad]);
      sum_total_s3 = sum_total_s3 + sum_quad_s3[quad];
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[3]) begin
      key_q[4] <= key_q[3];
      abs_total_s4 <= abs_total_s3;
      sum_total_s4 <= sum_total_s3;
    end
  end

  // Form the seed mean and scale. The seed mean (16 * total + 16) >>> 5 is
  // taken as (total + 1) >>> 1, with the 1 added in the first quad.
  always_comb begin
    seed_half_s4 = sum_total_s4 >>> 1;
    if (seed_half_s4 > SEED_MEAN_MAX) begin
      seed_mean_s4 = STATS_W'(SEED_MEAN_MAX);
    end else if (seed_half_s4 < SEED_MEAN_MIN) begin
      seed_mean_s4 = STATS_W'(SEED_MEAN_MIN);
    end else begin
      seed_mean_s4 = STATS_W'(seed_half_s4);
    end
    if ((abs_total_s4 >> 1) > TOTAL_W'(65535)) begin
      seed_scale_s4 = '1;
    end else if ((abs_total_s4 >> 1) < TOTAL_W'(SCALE_FLOOR)) begin
      seed_scale_s4 = STATS_W'(SCALE_FLOOR);
    end else begin
      seed_scale_s4 = STATS_W'(abs_total_s4 >> 1);
    end
  end

  // Hold the key and the seed until the stored word arrives
  always_ff @(posedge clk) begin
    if (row_valid_q[SUM_STAGE]) begin
      key_q[SUM_STAGE+1] <= key_q[SUM_STAGE];
      seed_mean_q[SUM_STAGE+1] <= seed_mean_s4;
      seed_scale_q[SUM_STAGE+1] <= seed_scale_s4;
    end
    for (int stage = SUM_STAGE + 2; stage <= READ_STAGE; stage++) begin
      if (row_valid_q[stage-1]) begin
        key_q[stage] <= key_q[stage-1];
        seed_mean_q[stage] <= seed_mean_q[stage-1];
        seed_scale_q[stage] <= seed_scale_q[stage-1];
      end
    end
  end

  // Choose the row mode from the stored group state. A seed or waiting row
  // takes the seed scale, and a waiting row M = 0, so that its
  // normalization sees known values.
  assign group_state_s7 = key_q[READ_STAGE].fresh ? GROUP_EMPTY :
                          group_state_e'(stat_word_s7[STAT_WORD_W-1-:$bits(
      group_state_e
  )]);

  always_comb begin
    case (group_state_s7)
      GROUP_EMPTY: begin
        mode_s7 = (key_q[READ_STAGE].waiting || key_q[READ_STAGE].gapped) ? ROW_WAIT : ROW_SEED;
      end
      GROUP_VALID: mode_s7 = ROW_VALID;
      default: mode_s7 = ROW_WARM;
    endcase
  end

  always_comb begin
    key_row_s7 = key_q[READ_STAGE];
    key_row_s7.info.quiet = mode_s7 != ROW_VALID;
    key_row_s7.mode = mode_s7;
    key_row_s7.warm = group_state_s7[WARM_W-1:0];
    key_row_s7.hold = stat_word_s7[2*STATS_W+:HOLD_W];
    key_row_s7.mean = stat_word_s7[STATS_W+:STATS_W];
    key_row_s7.scale = stat_word_s7[STATS_W-1:0];
    if (group_state_s7 == GROUP_EMPTY) begin
      key_row_s7.hold  = '0;
      key_row_s7.mean  = (mode_s7 == ROW_SEED) ? seed_mean_q[READ_STAGE] : '0;
      key_row_s7.scale = seed_scale_q[READ_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[READ_STAGE]) begin
      key_q[READ_STAGE+1] <= key_row_s7;
    end
  end

  // Find the leading one and the mantissa of S
  always_comb begin
    logic [MANTISSA_W-1:0] mantissa;
    // verilator lint_off UNUSEDSIGNAL
    // The leading one of the mantissa is always set.
    logic mantissa_top;
    // verilator lint_on UNUSEDSIGNAL
    key_s8 = key_q[READ_STAGE+1];
    key_s8.lead = '0;
    for (int bit_index = 0; bit_index < STATS_W; bit_index++) begin
      if (key_q[READ_STAGE+1].scale[bit_index]) begin
        key_s8.lead = LEAD_W'(bit_index);
      end
    end
    if (key_s8.lead >= LEAD_W'(INDEX_W)) begin
      mantissa = MANTISSA_W'(key_q[READ_STAGE+1].scale >> (key_s8.lead - LEAD_W'(INDEX_W)));
    end else begin
      mantissa = MANTISSA_W'(key_q[READ_STAGE+1].scale << (LEAD_W'(INDEX_W) - key_s8.lead));
    end
    {mantissa_top, key_s8.index} = mantissa;
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[READ_STAGE+1]) begin
      key_q[READ_STAGE+2] <= key_s8;
    end
  end

  // Look up the reciprocal
  logic [RECIP_W-1:0] recip_s9;

  mfrb_norm_recip #(
    .INDEX_W(INDEX_W),
    .RECIP_W(RECIP_W)
  ) u_recip (
    .recip_index(key_q[READ_STAGE+2].index),
    .recip_value(recip_s9)
  );

  always_ff @(posedge clk) begin
    if (row_valid_q[READ_STAGE+2]) begin
      key_q[READ_STAGE+3] <= key_q[READ_STAGE+2];
      key_q[READ_STAGE+3].recip <= recip_s9;
    end
  end

  // Multiply by SNR_GAIN as 512 + 256 + 32 + 16 + 1
  always_ff @(posedge clk) begin
    if (row_valid_q[READ_STAGE+3]) begin
      key_q[READ_STAGE+4] <= key_q[READ_STAGE+3];
      key_q[READ_STAGE+4].part_hi <= (RECIP_PRODUCT_W'(key_q[READ_STAGE+3].recip) << 9) +
                                     (RECIP_PRODUCT_W'(key_q[READ_STAGE+3].recip) << 8);
      key_q[READ_STAGE+4].part_lo <= (RECIP_PRODUCT_W'(key_q[READ_STAGE+3].recip) << 5) +
                                     (RECIP_PRODUCT_W'(key_q[READ_STAGE+3].recip) << 4) +
                                     RECIP_PRODUCT_W'(key_q[READ_STAGE+3].recip);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[KEY_STAGE-1]) begin
      key_q[KEY_STAGE] <= key_q[KEY_STAGE-1];
      key_q[KEY_STAGE].recip_gain <= key_q[KEY_STAGE-1].part_hi + key_q[KEY_STAGE-1].part_lo;
    end
  end

  // Send the row as four beats in consecutive cycles
  assign beat_go = |row_valid_q[LAST_ROW_STAGE:KEY_STAGE];

  always_comb begin
    beat_index = '0;
    for (int beat = 0; beat < TRL_BEATS; beat++) begin
      if (row_valid_q[KEY_STAGE+beat]) begin
        beat_index = TRL_BEAT_W'(beat);
      end
    end
    key_beat = key_q[KEY_STAGE];
    key_beat.info.beat = beat_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_snr_valid <= 1'b0;
    end else if (ctrl_all_clear) begin
      stat_snr_valid <= 1'b0;
    end else begin
      stat_snr_valid <= beat_go;
    end
  end

  // Send zeros for a waiting row, which gives Z = 0 with the zero mean
  always_ff @(posedge clk) begin
    if (beat_go) begin
      stat_snr_info <= key_beat.info;
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        stat_snr_sample[lane] <= (key_beat.mode == ROW_WAIT) ? '0 :
            $signed(ring_q[key_beat.slot][TRL_LANES*beat_index+lane]);
      end
      stat_snr_mean  <= key_beat.mean;
      stat_snr_recip <= key_beat.recip_gain;
      stat_snr_lead  <= key_beat.lead;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      upd_q[1] <= '{
          info: key_beat.info,
          beam: key_beat.beam,
          gapped: key_beat.gapped,
          mode: key_beat.mode,
          warm: key_beat.warm,
          hold: key_beat.hold,
          mean: key_beat.mean,
          scale: key_beat.scale
      };
    end
  end

  // Advance the update chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      upd_valid_q <= '0;
    end else begin
      upd_valid_q <= {upd_valid_q[UPDATE_STAGES-1:1], beat_go};
    end
  end

  for (genvar stage = 2; stage <= UPDATE_STAGES; stage++) begin : g_upd
    always_ff @(posedge clk) begin
      if (upd_valid_q[stage-1]) begin
        upd_q[stage] <= upd_q[stage-1];
      end
    end
  end

  // Form the deviations
  always_ff @(posedge clk) begin
    if (upd_valid_q[1]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        dev_u2[lane] <= (DELTA_W'($signed(stat_snr_sample[lane])) <<< WORD_FRAC) -
            DELTA_W'($signed(upd_q[1].mean));
      end
    end
  end

  // Clip the deviations to TRIAL_CLIP scales, take their magnitudes and mark
  // the samples beyond one scale and beyond the limit. A lower bound is
  // tested as dev + bound < 0, so no negated bound sits ahead of a
  // comparator.
  always_comb begin
    logic signed [CLIP_W:0] limit;
    logic signed [CLIP_W:0] scale;
    limit = (CLIP_W + 1)'(upd_q[2].scale) * (CLIP_W + 1)'(TRIAL_CLIP);
    scale = (CLIP_W + 1)'(upd_q[2].scale);
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      logic above;
      logic below;
      logic signed [DELTA_W:0] lower;
      logic signed [DELTA_W:0] lower_scale;
      lower = (DELTA_W + 1)'(dev_u2[lane]) + (DELTA_W + 1)'(limit);
      lower_scale = (DELTA_W + 1)'(dev_u2[lane]) + (DELTA_W + 1)'(scale);
      above = dev_u2[lane] > DELTA_W'(limit);
      below = lower[DELTA_W];
      beyond_u2[lane] = above || below;
      over_u2[lane] = (dev_u2[lane] > DELTA_W'(scale)) || lower_scale[DELTA_W];
      if (above) begin
        clip_u2[lane] = CLIP_W'(limit);
      end else if (below) begin
        clip_u2[lane] = -CLIP_W'(limit);
      end else begin
        clip_u2[lane] = CLIP_W'(dev_u2[lane]);
      end
      if (above || below) begin
        mag_u2[lane] = (CLIP_W - 1)'(limit);
      end else begin
        mag_u2[lane] = dev_u2[lane][DELTA_W-1] ? (CLIP_W - 1)'(-dev_u2[lane]) :
                                                 (CLIP_W - 1)'(dev_u2[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[2]) begin
      clip_u3   <= clip_u2;
      mag_u3    <= mag_u2;
      over_u3   <= over_u2;
      beyond_u3 <= beyond_u2;
    end
  end

  // Sum the beat in two steps and count its marked samples
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      clip_sum_u3[half] = '0;
      mag_sum_u3[half]  = '0;
      for (int lane = 0; lane < TRL_LANES / 2; lane++) begin
        clip_sum_u3[half] = clip_sum_u3[half] + BEAT_SUM_W'(clip_u3[half*TRL_LANES/2+lane]);
        mag_sum_u3[half]  = mag_sum_u3[half] + BEAT_SUM_W'(mag_u3[half*TRL_LANES/2+lane]);
      end
    end
    over_count_u3   = '0;
    beyond_count_u3 = '0;
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      over_count_u3   = over_count_u3 + (LANE_W + 1)'(over_u3[lane]);
      beyond_count_u3 = beyond_count_u3 + (LANE_W + 1)'(beyond_u3[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[3]) begin
      clip_sum_u4     <= clip_sum_u3;
      mag_sum_u4      <= mag_sum_u3;
      over_count_u4   <= over_count_u3;
      beyond_count_u4 <= beyond_count_u3;
    end
  end

  // Accumulate the row
  always_ff @(posedge clk) begin
    if (upd_valid_q[4]) begin
      clip_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : clip_acc_q) +
                    ROW_SUM_W'(clip_sum_u4[0]) + ROW_SUM_W'(clip_sum_u4[1]);
      mag_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : mag_acc_q) +
                   ROW_SUM_W'(mag_sum_u4[0]) + ROW_SUM_W'(mag_sum_u4[1]);
      over_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : over_acc_q) + COUNT_W'(over_count_u4);
      beyond_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : beyond_acc_q) + COUNT_W'(beyond_count_u4);
    end
  end

  // Form the rounded mean step with a shift of 9, or 5 plus the warm block
  // count while warm, the warm scale step, and the quantile factor 2c - 27
  assign warm_shift_u5 = LEAD_W'(SAMPLE_W) + LEAD_W'(upd_q[5].warm);

  always_comb begin
    update_t clip_total;
    update_t mag_total;
    update_t scale_term;
    update_t wide_term;
    update_t lower;
    logic [LEAD_W-1:0] mean_shift;
    mean_shift = (upd_q[5].mode == ROW_VALID) ? LEAD_W'(SAMPLE_W + TRIAL_MEAN_SHIFT) :
                                                warm_shift_u5;
    clip_total = update_t'(clip_acc_q);
    mag_total = $signed({{(UPDATE_W - ROW_SUM_W) {1'b0}}, mag_acc_q});
    scale_term = $signed({{(UPDATE_W - STATS_W - SAMPLE_W) {1'b0}}, upd_q[5].scale, SAMPLE_W'(0)});
    wide_term = $signed({{(UPDATE_W - STATS_W - TRIAL_WIDE_SHIFT) {1'b0}}, upd_q[5].scale,
                         TRIAL_WIDE_SHIFT'(0)});
    lower = clip_total + wide_term;
    mean_step_u5 = (clip_total + (update_t'(1) <<< (mean_shift - LEAD_W'(1)))) >>> mean_shift;
    scale_step_u5 = (mag_total - scale_term + (update_t'(1) <<< (warm_shift_u5 - LEAD_W'(1)))) >>>
        warm_shift_u5;
    wide_u5 = (clip_total > wide_term) || lower[UPDATE_W-1];
    factor_u5 = (factor_t'(over_acc_q) <<< 1) - factor_t'(TRIAL_QUANT_TARGET);
  end

  assign upd_last = upd_q[5].info.beat == TRL_BEAT_W'(TRL_BEATS - 1);

  always_ff @(posedge clk) begin
    if (upd_valid_q[5] && upd_last) begin
      mean_step_q <= mean_step_u5[NEXT_W-1:0];
      warm_step_q <= scale_step_u5[NEXT_W-1:0];
      factor_q    <= factor_u5;
      disturbed_q <= wide_u5 || (beyond_acc_q >= COUNT_W'(TRIAL_OUTLIERS));
    end
  end

  // Limit the mean step of a valid row and multiply out the quantile step
  always_comb begin
    next_t mean_limit;
    logic signed [NEXT_W:0] lower;
    mean_limit = NEXT_W'(upd_q[6].scale >> TRIAL_MEAN_LIMIT);
    lower = (NEXT_W + 1)'(mean_step_q) + (NEXT_W + 1)'(mean_limit);
    mean_limited_u6 = mean_step_q;
    if (upd_q[6].mode == ROW_VALID) begin
      if (mean_step_q > mean_limit) begin
        mean_limited_u6 = mean_limit;
      end else if (lower[NEXT_W]) begin
        mean_limited_u6 = -mean_limit;
      end
    end
    product_u6 = $signed({1'b0, upd_q[6].scale}) * product_t'(factor_q);
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[6] && (upd_q[6].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      mean_limited_q <= mean_limited_u6;
      warm_step_u6_q <= warm_step_q;
      product_q      <= product_u6;
      disturbed_u6_q <= disturbed_q;
    end
  end

  // Round the quantile step, choose the scale step and the hold count, and
  // add the mean step. A disturbed block keeps S until the hold count is
  // full, and a seed keeps its own values.
  always_comb begin
    quant_step_u7 = (product_q + (product_t'(1) <<< (TRIAL_QUANT_SHIFT - 1))) >>> TRIAL_QUANT_SHIFT;
    scale_step_u7 = '0;
    hold_next_u7 = '0;
    mean_next_u7 = NEXT_W'($signed(upd_q[7].mean)) + mean_limited_q;
    case (upd_q[7].mode)
      ROW_VALID: begin
        if (!disturbed_u6_q || (upd_q[7].hold == HOLD_W'(TRIAL_HOLD_MAX))) begin
          scale_step_u7 = quant_step_u7[NEXT_W-1:0];
        end
        if (disturbed_u6_q) begin
          hold_next_u7 = (upd_q[7].hold == HOLD_W'(TRIAL_HOLD_MAX)) ? upd_q[7].hold :
                                                                      upd_q[7].hold + 1'b1;
        end
      end
      ROW_WARM: scale_step_u7 = warm_step_u6_q;
      default:  mean_next_u7 = NEXT_W'($signed(upd_q[7].mean));
    endcase
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[7] && (upd_q[7].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      scale_step_q <= scale_step_u7;
      hold_next_q  <= hold_next_u7;
      mean_next_q  <= mean_next_u7;
    end
  end

  // Add the scale step
  assign scale_next_u8 = $signed(NEXT_W'(upd_q[8].scale)) + scale_step_q;

  always_ff @(posedge clk) begin
    if (upd_valid_q[8] && (upd_q[8].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      scale_next_q <= scale_next_u8;
      mean_final_q <= mean_next_q;
      hold_final_q <= hold_next_q;
    end
  end

  // Clamp, or keep the stored word of a gapped row
  always_comb begin
    if (mean_final_q > MEAN_MAX) begin
      mean_write = STATS_W'(MEAN_MAX);
    end else if (mean_final_q < MEAN_MIN) begin
      mean_write = STATS_W'(MEAN_MIN);
    end else begin
      mean_write = STATS_W'(mean_final_q);
    end
    if (scale_next_q > SCALE_MAX) begin
      scale_write = STATS_W'(SCALE_MAX);
    end else if (scale_next_q < SCALE_MIN) begin
      scale_write = STATS_W'(SCALE_MIN);
    end else begin
      scale_write = STATS_W'(scale_next_q);
    end
    hold_write = hold_final_q;
    if (upd_q[UPDATE_STAGES].gapped && (upd_q[UPDATE_STAGES].mode != ROW_WAIT)) begin
      mean_write  = upd_q[UPDATE_STAGES].mean;
      scale_write = upd_q[UPDATE_STAGES].scale;
      hold_write  = upd_q[UPDATE_STAGES].hold;
    end
  end

  // Write back every row, a waiting one too, because its word carries the
  // group state
  assign stat_we = upd_valid_q[UPDATE_STAGES] &&
                   (upd_q[UPDATE_STAGES].info.beat == TRL_BEAT_W'(TRL_BEATS - 1));
  assign stat_waddr = STAT_ADDR_W'({
    upd_q[UPDATE_STAGES].beam, upd_q[UPDATE_STAGES].info.row[TRIAL_W-1:0]
  });
  assign stat_wdata = {group_state_next, hold_write, mean_write, scale_write};

  // Step the group state. A gapped warm row keeps its warm count.
  always_comb begin
    case (upd_q[UPDATE_STAGES].mode)
      ROW_WAIT: group_state_next = GROUP_EMPTY;
      ROW_SEED: group_state_next = GROUP_WARM0;
      ROW_WARM: begin
        case ({
          upd_q[UPDATE_STAGES].gapped, upd_q[UPDATE_STAGES].warm
        })
          3'b000:  group_state_next = GROUP_WARM1;
          3'b001:  group_state_next = GROUP_WARM2;
          3'b010:  group_state_next = GROUP_WARM3;
          3'b011:  group_state_next = GROUP_VALID;
          3'b100:  group_state_next = GROUP_WARM0;
          3'b101:  group_state_next = GROUP_WARM1;
          3'b110:  group_state_next = GROUP_WARM2;
          default: group_state_next = GROUP_WARM3;
        endcase
      end
      default:  group_state_next = GROUP_VALID;
    endcase
  end

  assign stat_ctrl_busy = (row_valid_q != '0) || (upd_valid_q != '0) || ram_busy;

endmodule
