// Trial row statistics

module mfrb_trial_stats
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
  import mfrb_box_tab_pkg::SEED_WAIT;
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
  output logic                            stat_snr_valid,
  output trl_info_t                       stat_snr_info,
  output row_word_t [      TRL_LANES-1:0] stat_snr_sample,
  output logic      [        STATS_W-1:0] stat_snr_mean,
  output logic      [RECIP_PRODUCT_W-1:0] stat_snr_recip,
  output logic      [         LEAD_W-1:0] stat_snr_lead,
  output logic                            stat_ctrl_busy
);

  localparam int unsigned STAT_WORD_W = $bits(group_state_e) + 2 * STATS_W;
  localparam int unsigned STAT_DEPTH = NUM_BEAMS * NUM_TRIALS;
  localparam int unsigned STAT_ADDR_W = $clog2(STAT_DEPTH);
  localparam int unsigned STAT_PARTS = 32;
  localparam int unsigned PART_W = $clog2(STAT_PARTS);
  localparam int unsigned PART_DEPTH = STAT_DEPTH / STAT_PARTS;
  localparam int unsigned PART_ADDR_W = STAT_ADDR_W - PART_W;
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
  localparam int unsigned KEY_STAGE = 8;
  localparam int unsigned LAST_ROW_STAGE = KEY_STAGE + TRL_BEATS - 1;
  localparam int unsigned UPDATE_STAGES = 8;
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
    row_mode_e mode;
    logic [WARM_W-1:0] warm;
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
    row_mode_e mode;
    logic [WARM_W-1:0] warm;
    logic [STATS_W-1:0] mean;
    logic [STATS_W-1:0] scale;
  } upd_t;

  logic [LAST_ROW_STAGE:1] row_valid_q;
  key_t [KEY_STAGE:1] key_q;
  logic [RING_W-1:0] ring_ptr_q;
  logic [RING_DEPTH-1:0][BLOCK_LEN-1:0][FDMT_WORD_W-1:0] ring_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] seen_q;

  logic [STAT_ADDR_W-1:0] stat_raddr;
  logic [STAT_PARTS-1:0][STAT_WORD_W-1:0] stat_rdata;
  logic [STAT_PARTS-1:0][STAT_WORD_W-1:0] stat_word_s3;
  logic [PART_W-1:0] part_s3;
  logic [STAT_WORD_W-1:0] stat_pick_s3;
  group_state_e group_state_s3;
  row_mode_e mode_s3;
  logic seed_s3;
  logic read_q;
  logic [STAT_ADDR_W-1:0] read_addr_q;
  logic stat_we;
  logic [STAT_ADDR_W-1:0] stat_waddr;
  logic [STAT_WORD_W-1:0] stat_wdata;
  logic write_valid_q;
  logic [STAT_ADDR_W-1:0] write_addr_q;
  logic [STAT_WORD_W-1:0] write_word_q;
  logic stat_write;
  logic waiting_s0;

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
  key_t key_row_s4;
  key_t key_s4;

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
  dev_t [TRL_LANES-1:0] dev_u2;
  clip_t [TRL_LANES-1:0] clip_u2;
  logic [TRL_LANES-1:0][CLIP_W-2:0] mag_u2;
  clip_t [TRL_LANES-1:0] clip_u3;
  logic [TRL_LANES-1:0][CLIP_W-2:0] mag_u3;
  beat_sum_t [1:0] clip_sum_u3;
  logic [1:0][BEAT_SUM_W-1:0] mag_sum_u3;
  beat_sum_t [1:0] clip_sum_u4;
  logic [1:0][BEAT_SUM_W-1:0] mag_sum_u4;
  logic signed [ROW_SUM_W-1:0] clip_acc_q;
  logic [ROW_SUM_W-1:0] mag_acc_q;
  logic [LEAD_W-1:0] mean_shift_u5;
  logic [LEAD_W-1:0] scale_shift_u5;
  // verilator lint_off UNUSEDSIGNAL
  // A warm step reaches four scales, so it needs 20 bits and the upper bits
  // only repeat the sign.
  update_t mean_step_u5;
  update_t scale_step_u5;
  // verilator lint_on UNUSEDSIGNAL
  logic wide_mean_u5;
  next_t mean_step_q;
  next_t scale_step_q;
  logic wide_mean_q;
  next_t mean_limited_u6;
  next_t scale_limited_u6;
  next_t mean_limited_q;
  next_t scale_limited_q;
  next_t mean_next_u7;
  next_t scale_next_u7;
  next_t mean_next_q;
  next_t scale_next_q;
  logic [STATS_W-1:0] mean_write;
  logic [STATS_W-1:0] scale_write;
  group_state_e group_state_next;

  // Check the gain that the shifts below implement
  if (SNR_GAIN != 817) begin : g_gain_check
    $error("mfrb_trial_stats multiplies by a fixed SNR_GAIN");
  end

  // Check the warm states against the warm length
  if (TRIAL_WARM_BLOCKS != 4) begin : g_warm_check
    $error("group_state_e holds exactly four warm states");
  end

  // Row statistics SRAM, one word a row holding the group state, M and S.
  // It is cut into parts by the top address bits, and each part's word is
  // registered before the part is chosen. The read is registered at issue,
  // because the issue decision would otherwise reach every macro's address
  // pins.
  assign stat_raddr = STAT_ADDR_W'({iss_stat_beam, iss_stat_row.row[TRIAL_W-1:0]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      read_q <= 1'b0;
    end else if (iss_stat_valid || read_q) begin
      read_q <= iss_stat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_stat_valid) begin
      read_addr_q <= stat_raddr;
    end
  end

  // Hold the write-back while a row is read. Rows are issued at least four
  // cycles apart and each writes once, so the held word goes out in the next
  // cycle and no second word arrives before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      write_valid_q <= 1'b0;
    end else if (stat_we || stat_write) begin
      write_valid_q <= stat_we;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_we) begin
      write_addr_q <= stat_waddr;
      write_word_q <= stat_wdata;
    end
  end

  assign stat_write = write_valid_q && !read_q;

  for (genvar part = 0; part < STAT_PARTS; part++) begin : g_stat_part
    logic part_read;
    logic part_write;

    assign part_read  = read_q && (read_addr_q[STAT_ADDR_W-1-:PART_W] == PART_W'(part));
    assign part_write = stat_write && (write_addr_q[STAT_ADDR_W-1-:PART_W] == PART_W'(part));

    mfrb_ram_sp #(
      .DEPTH(PART_DEPTH),
      .WIDTH(STAT_WORD_W)
    ) u_stat_ram (
      .clk  (clk),
      .en   (part_read || part_write),
      .we   (part_write),
      .addr (read_q ? read_addr_q[PART_ADDR_W-1:0] : write_addr_q[PART_ADDR_W-1:0]),
      .wdata(write_word_q),
      .rdata(stat_rdata[part])
    );
  end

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

  // Keep the samples of the last four rows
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

  // Compare the blocks since the epoch with the group's seed wait
  assign waiting_s0 = 32'(iss_stat_age) < SEED_WAIT[iss_stat_row.row[TRIAL_W-1:GROUP_ROW_W]];

  // Start the row key. Its mode and quiet bit follow from the stored group
  // state in cycle 3.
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
      stat_word_s3 <= stat_rdata;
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

  // Pick the stored word of the row and choose the row mode from its group
  // state. A seed or waiting row takes M = 0 here and the seed scale later,
  // so that its normalization sees known values.
  assign part_s3 = PART_W'({key_q[3].beam, key_q[3].info.row[TRIAL_W-1:0]} >> PART_ADDR_W);
  assign stat_pick_s3 = stat_word_s3[part_s3];
  assign group_state_s3 = key_q[3].fresh ? GROUP_EMPTY :
                          group_state_e'(stat_pick_s3[STAT_WORD_W-1-:$bits(
      group_state_e
  )]);

  always_comb begin
    case (group_state_s3)
      GROUP_EMPTY: mode_s3 = key_q[3].waiting ? ROW_WAIT : ROW_SEED;
      GROUP_VALID: mode_s3 = ROW_VALID;
      default: mode_s3 = ROW_WARM;
    endcase
  end

  assign seed_s3 = group_state_s3 == GROUP_EMPTY;

  always_ff @(posedge clk) begin
    if (row_valid_q[3]) begin
      key_q[4] <= key_q[3];
      key_q[4].info.quiet <= mode_s3 != ROW_VALID;
      key_q[4].mode <= mode_s3;
      key_q[4].warm <= group_state_s3[WARM_W-1:0];
      key_q[4].mean <= seed_s3 ? '0 : stat_pick_s3[2*STATS_W-1:STATS_W];
      key_q[4].scale <= stat_pick_s3[STATS_W-1:0];
      abs_total_s4 <= abs_total_s3;
      sum_total_s4 <= sum_total_s3;
    end
  end

  // Form the seed mean and scale and choose the row key. The seed mean
  // (16 * total + 16) >>> 5 is taken as (total + 1) >>> 1, with the 1 added
  // in the first quad.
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
    key_row_s4 = key_q[4];
    if ((key_q[4].mode == ROW_WAIT) || (key_q[4].mode == ROW_SEED)) begin
      key_row_s4.scale = seed_scale_s4;
    end
    if (key_q[4].mode == ROW_SEED) begin
      key_row_s4.mean = seed_mean_s4;
    end
  end

  // Find the leading one and the mantissa of S
  always_comb begin
    logic [MANTISSA_W-1:0] mantissa;
    // verilator lint_off UNUSEDSIGNAL
    // The leading one of the mantissa is always set.
    logic mantissa_top;
    // verilator lint_on UNUSEDSIGNAL
    key_s4 = key_row_s4;
    key_s4.lead = '0;
    for (int bit_index = 0; bit_index < STATS_W; bit_index++) begin
      if (key_row_s4.scale[bit_index]) begin
        key_s4.lead = LEAD_W'(bit_index);
      end
    end
    if (key_s4.lead >= LEAD_W'(INDEX_W)) begin
      mantissa = MANTISSA_W'(key_row_s4.scale >> (key_s4.lead - LEAD_W'(INDEX_W)));
    end else begin
      mantissa = MANTISSA_W'(key_row_s4.scale << (LEAD_W'(INDEX_W) - key_s4.lead));
    end
    {mantissa_top, key_s4.index} = mantissa;
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[4]) begin
      key_q[5] <= key_s4;
    end
  end

  // Look up the reciprocal
  logic [RECIP_W-1:0] recip_s5;

  mfrb_norm_recip #(
    .INDEX_W(INDEX_W),
    .RECIP_W(RECIP_W)
  ) u_recip (
    .recip_index(key_q[5].index),
    .recip_value(recip_s5)
  );

  always_ff @(posedge clk) begin
    if (row_valid_q[5]) begin
      key_q[6] <= key_q[5];
      key_q[6].recip <= recip_s5;
    end
  end

  // Multiply by SNR_GAIN as 512 + 256 + 32 + 16 + 1
  always_ff @(posedge clk) begin
    if (row_valid_q[6]) begin
      key_q[7] <= key_q[6];
      key_q[7].part_hi <= (RECIP_PRODUCT_W'(key_q[6].recip) << 9) +
                          (RECIP_PRODUCT_W'(key_q[6].recip) << 8);
      key_q[7].part_lo <= (RECIP_PRODUCT_W'(key_q[6].recip) << 5) +
                          (RECIP_PRODUCT_W'(key_q[6].recip) << 4) +
                          RECIP_PRODUCT_W'(key_q[6].recip);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[7]) begin
      key_q[8] <= key_q[7];
      key_q[8].recip_gain <= key_q[7].part_hi + key_q[7].part_lo;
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
          mode: key_beat.mode,
          warm: key_beat.warm,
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

  // Clip the deviations to TRIAL_CLIP scales and take their magnitudes. The
  // lower bound is tested as dev + limit < 0, so no negated limit sits ahead
  // of the comparator.
  always_comb begin
    logic signed [CLIP_W:0] limit;
    limit = (CLIP_W + 1)'(upd_q[2].scale) * (CLIP_W + 1)'(TRIAL_CLIP);
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      logic above;
      logic below;
      logic signed [DELTA_W:0] lower;
      lower = (DELTA_W + 1)'(dev_u2[lane]) + (DELTA_W + 1)'(limit);
      above = dev_u2[lane] > DELTA_W'(limit);
      below = lower[DELTA_W];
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
      clip_u3 <= clip_u2;
      mag_u3  <= mag_u2;
    end
  end

  // Sum the beat in two steps
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      clip_sum_u3[half] = '0;
      mag_sum_u3[half]  = '0;
      for (int lane = 0; lane < TRL_LANES / 2; lane++) begin
        clip_sum_u3[half] = clip_sum_u3[half] + BEAT_SUM_W'(clip_u3[half*TRL_LANES/2+lane]);
        mag_sum_u3[half]  = mag_sum_u3[half] + BEAT_SUM_W'(mag_u3[half*TRL_LANES/2+lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[3]) begin
      clip_sum_u4 <= clip_sum_u3;
      mag_sum_u4  <= mag_sum_u3;
    end
  end

  // Accumulate the row
  always_ff @(posedge clk) begin
    if (upd_valid_q[4]) begin
      clip_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : clip_acc_q) +
                    ROW_SUM_W'(clip_sum_u4[0]) + ROW_SUM_W'(clip_sum_u4[1]);
      mag_acc_q <= ((upd_q[4].info.beat == '0) ? '0 : mag_acc_q) +
                   ROW_SUM_W'(mag_sum_u4[0]) + ROW_SUM_W'(mag_sum_u4[1]);
    end
  end

  // Form the rounded steps, shifted by 5 plus the warm block count while
  // warm
  always_comb begin
    if (upd_q[5].mode == ROW_VALID) begin
      mean_shift_u5  = LEAD_W'(SAMPLE_W + TRIAL_MEAN_SHIFT);
      scale_shift_u5 = LEAD_W'(SAMPLE_W + TRIAL_SCALE_SHIFT);
    end else begin
      mean_shift_u5  = LEAD_W'(SAMPLE_W) + LEAD_W'(upd_q[5].warm);
      scale_shift_u5 = LEAD_W'(SAMPLE_W) + LEAD_W'(upd_q[5].warm);
    end
  end

  always_comb begin
    update_t clip_total;
    update_t mag_total;
    update_t scale_term;
    update_t lower;
    clip_total = update_t'(clip_acc_q);
    mag_total = $signed({{(UPDATE_W - ROW_SUM_W) {1'b0}}, mag_acc_q});
    scale_term = $signed({{(UPDATE_W - STATS_W - SAMPLE_W) {1'b0}}, upd_q[5].scale, SAMPLE_W'(0)});
    lower = clip_total + scale_term;
    mean_step_u5 = (clip_total + (update_t'(1) <<< (mean_shift_u5 - LEAD_W'(1)))) >>> mean_shift_u5;
    scale_step_u5 = (mag_total - scale_term + (update_t'(1) <<< (scale_shift_u5 - LEAD_W'(1)))) >>>
        scale_shift_u5;
    wide_mean_u5 = (clip_total > scale_term) || lower[UPDATE_W-1];
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[5] && (upd_q[5].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      mean_step_q  <= mean_step_u5[NEXT_W-1:0];
      scale_step_q <= scale_step_u5[NEXT_W-1:0];
      wide_mean_q  <= wide_mean_u5;
    end
  end

  // Limit the steps of a valid row. A block whose mean lies beyond one scale
  // leaves S as it is, and S rises by at least SCALE_FLOOR so that a row at
  // the floor can recover.
  always_comb begin
    next_t mean_limit;
    next_t scale_rise;
    logic signed [NEXT_W:0] lower;
    mean_limit = NEXT_W'(upd_q[6].scale >> TRIAL_MEAN_LIMIT);
    scale_rise = NEXT_W'(upd_q[6].scale >> TRIAL_SCALE_RISE);
    lower = (NEXT_W + 1)'(mean_step_q) + (NEXT_W + 1)'(mean_limit);
    if (scale_rise < SCALE_MIN) begin
      scale_rise = SCALE_MIN;
    end
    mean_limited_u6  = mean_step_q;
    scale_limited_u6 = scale_step_q;
    if (upd_q[6].mode == ROW_VALID) begin
      if (mean_step_q > mean_limit) begin
        mean_limited_u6 = mean_limit;
      end else if (lower[NEXT_W]) begin
        mean_limited_u6 = -mean_limit;
      end
      if (wide_mean_q) begin
        scale_limited_u6 = '0;
      end else if (scale_step_q > scale_rise) begin
        scale_limited_u6 = scale_rise;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[6] && (upd_q[6].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      mean_limited_q  <= mean_limited_u6;
      scale_limited_q <= scale_limited_u6;
    end
  end

  // Add the steps, or keep the seed
  always_comb begin
    mean_next_u7  = NEXT_W'($signed(upd_q[7].mean)) + mean_limited_q;
    scale_next_u7 = $signed(NEXT_W'(upd_q[7].scale)) + scale_limited_q;
    if (upd_q[7].mode == ROW_SEED) begin
      mean_next_u7  = NEXT_W'($signed(upd_q[7].mean));
      scale_next_u7 = $signed(NEXT_W'(upd_q[7].scale));
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_q[7] && (upd_q[7].info.beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      mean_next_q  <= mean_next_u7;
      scale_next_q <= scale_next_u7;
    end
  end

  // Clamp and write back
  always_comb begin
    if (mean_next_q > MEAN_MAX) begin
      mean_write = STATS_W'(MEAN_MAX);
    end else if (mean_next_q < MEAN_MIN) begin
      mean_write = STATS_W'(MEAN_MIN);
    end else begin
      mean_write = STATS_W'(mean_next_q);
    end
    if (scale_next_q > SCALE_MAX) begin
      scale_write = STATS_W'(SCALE_MAX);
    end else if (scale_next_q < SCALE_MIN) begin
      scale_write = STATS_W'(SCALE_MIN);
    end else begin
      scale_write = STATS_W'(scale_next_q);
    end
  end

  // Write back every row, a waiting one too, because its word carries the
  // group state
  assign stat_we = upd_valid_q[8] && (upd_q[8].info.beat == TRL_BEAT_W'(TRL_BEATS - 1));
  assign stat_waddr = STAT_ADDR_W'({upd_q[8].beam, upd_q[8].info.row[TRIAL_W-1:0]});
  assign stat_wdata = {group_state_next, mean_write, scale_write};

  // Step the group state
  always_comb begin
    case (upd_q[8].mode)
      ROW_WAIT: group_state_next = GROUP_EMPTY;
      ROW_SEED: group_state_next = GROUP_WARM0;
      ROW_WARM: begin
        case (upd_q[8].warm)
          2'd0: group_state_next = GROUP_WARM1;
          2'd1: group_state_next = GROUP_WARM2;
          2'd2: group_state_next = GROUP_WARM3;
          default: group_state_next = GROUP_VALID;
        endcase
      end
      default:  group_state_next = GROUP_VALID;
    endcase
  end

  assign stat_ctrl_busy = (row_valid_q != '0) || (upd_valid_q != '0) || write_valid_q || read_q;

endmodule
