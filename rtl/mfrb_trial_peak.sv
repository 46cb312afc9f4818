// Trial peak finding

module mfrb_trial_peak
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_all_clear,
  input  logic                                                 box_peak_valid,
  input  trl_info_t                                            box_peak_info,
  input  logic      [TRL_LANES-1:0][NUM_WIDTHS-1:0][SNR_W-1:0] box_peak_snr,
  input  trl_ctx_t  [  NUM_CTX-1:0]                            ctx_all,
  output logic                                                 peak_out_valid,
  output trl_info_t                                            peak_out_info,
  output trl_peak_t                                            peak_out_best,
  output logic                                                 peak_ctrl_busy
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned KEYS = TRL_LANES * NUM_WIDTHS;
  localparam int unsigned KEYS_1 = KEYS / 2;
  localparam int unsigned KEYS_3 = KEYS_1 / 4;
  localparam int unsigned KEYS_5 = (KEYS_3 + 3) / 4;
  localparam int unsigned PAIRS_PER_LANE = NUM_WIDTHS / 2;

  // A larger key wins, so the sample and width go in inverted to break ties
  // toward the earlier sample and the smaller width
  typedef struct packed {
    logic hit;
    logic [SNR_W-1:0] snr;
    logic [SAMPLE_W-1:0] sample_inv;
    logic [WIDTH_W-1:0] width_inv;
  } key_t;

  function automatic key_t key_max(key_t first_key, key_t second_key);
    return (second_key > first_key) ? second_key : first_key;
  endfunction

  logic [STAGES:1] valid_q;
  trl_info_t [STAGES:1] info_q;
  key_t [KEYS-1:0] key_s0;
  key_t [KEYS_1-1:0] key_s1;
  key_t [KEYS_1-1:0] key_s1_hit;
  logic [TRL_LANES-1:0][SNR_W-1:0] threshold_s1;
  logic [TRL_LANES-1:0][SNR_W-1:0] threshold_s0;
  key_t [KEYS_3-1:0] key_s2;
  key_t [KEYS_5-1:0] key_s3;
  key_t best_s3;
  key_t row_best;
  key_t row_best_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the detection thresholds and the sample banks are needed here.
  trl_ctx_t ctx_s0;
  // verilator lint_on UNUSEDSIGNAL

  // Pairs of widths must not straddle two lanes
  if (NUM_WIDTHS % 2 != 0) begin : g_odd_widths
    $error("mfrb_trial_peak: the width count must be even");
  end

  // Advance the stage bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], box_peak_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (box_peak_valid) begin
      info_q[1] <= box_peak_info;
    end
  end

  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  // Look up the threshold of each lane's sample bank
  assign ctx_s0 = ctx_all[box_peak_info.tag];

  always_comb begin
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      logic [SAMPLE_W-1:0] sample;
      sample = SAMPLE_W'(TRL_LANES * int'(box_peak_info.beat) + lane);
      threshold_s0[lane] = ctx_s0.trial_thresh[ctx_s0.sample_bank[sample]];
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        key_s0[lane*NUM_WIDTHS+w] = '{
            hit: 1'b0,
            snr: box_peak_snr[lane][w],
            sample_inv: ~sample,
            width_inv: ~WIDTH_W'(w)
        };
      end
    end
  end

  // Reduce the width pairs of each lane before the threshold compare. Both keys
  // of a pair share one sample and so one threshold, and the hit rises with
  // the S/N, so the pair's winner is the same with or without it. This keeps
  // the context lookup off the compare path.
  always_ff @(posedge clk) begin
    if (box_peak_valid) begin
      threshold_s1 <= threshold_s0;
      for (int index = 0; index < KEYS_1; index++) begin
        key_s1[index] <= key_max(key_s0[2*index], key_s0[2*index+1]);
      end
    end
  end

  // Qualify each pair's winner against its lane's threshold
  always_comb begin
    for (int index = 0; index < KEYS_1; index++) begin
      key_s1_hit[index] = key_s1[index];
      key_s1_hit[index].hit = key_s1[index].snr >= threshold_s1[index/PAIRS_PER_LANE];
    end
  end

  // Reduce two levels a stage
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int index = 0; index < KEYS_3; index++) begin
        key_s2[index] <= key_max(
            key_max(
                key_s1_hit[4*index], key_s1_hit[4*index+1]
            ),
            key_max(
                key_s1_hit[4*index+2], key_s1_hit[4*index+3])
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int index = 0; index < KEYS_5; index++) begin
        key_t best;
        best = key_s2[4*index];
        for (int part = 1; part < 4; part++) begin
          if (4 * index + part < KEYS_3) begin
            best = key_max(best, key_s2[4*index+part]);
          end
        end
        key_s3[index] <= best;
      end
    end
  end

  always_comb begin
    best_s3 = key_s3[0];
    for (int index = 1; index < KEYS_5; index++) begin
      best_s3 = key_max(best_s3, key_s3[index]);
    end
  end

  // Keep the best of the row block, which a quiet row does not report
  assign row_best = (info_q[3].beat == '0) ? best_s3 : key_max(row_best_q, best_s3);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      row_best_q <= row_best;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_out_valid <= 1'b0;
    end else if (ctrl_all_clear) begin
      peak_out_valid <= 1'b0;
    end else begin
      peak_out_valid <= valid_q[3] && (info_q[3].beat == TRL_BEAT_W'(TRL_BEATS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3] && (info_q[3].beat == TRL_BEAT_W'(TRL_BEATS - 1))) begin
      peak_out_info <= info_q[3];
      peak_out_best <= '{
          hit: row_best.hit && !info_q[3].quiet,
          snr: row_best.snr,
          sample : ~row_best.sample_inv,
          width: ~row_best.width_inv
      };
    end
  end

  assign peak_ctrl_busy = (valid_q != '0) || peak_out_valid;

endmodule
