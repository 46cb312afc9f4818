// Normalization to signed 8 bits

module mfrb_norm
  import mfrb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Normalization starts no memory work, so a halt only needs the pipeline to drain.
  input  logic        ctrl_all_halt,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        ctrl_all_clear,
  // verilator lint_off UNUSEDSIGNAL
  // Only the gain of the committed set is stored here.
  input  cfg_commit_t ctrl_all_commit,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        rfi_nrm_valid,
  input  rfi_beat_t   rfi_nrm_beat,
  output logic        nrm_rfi_ready,
  output logic        nrm_dec_valid,
  output nrm_beat_t   nrm_dec_beat,
  input  logic        dec_nrm_ready,
  output logic        nrm_ctrl_idle
);

  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_HALF_W = GAIN_W / 2;
  localparam int unsigned RECIP_W = 10;
  localparam int unsigned RECIP_HALF_W = RECIP_W / 2;
  localparam int unsigned MANTISSA_W = 8;
  localparam int unsigned INDEX_W = MANTISSA_W - 1;
  localparam int unsigned LEAD_W = $clog2(STAT_W);
  localparam int unsigned GAIN_PART_W = DEV_W + GAIN_HALF_W + 1;
  localparam int unsigned SCALED_W = DEV_W + GAIN_W;
  localparam int unsigned RECIP_PART_W = SCALED_W + RECIP_HALF_W + 1;
  localparam int unsigned PRODUCT_W = SCALED_W + RECIP_W;
  localparam int unsigned SHIFT_BASE = 17;
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned LAST_STAGE = 6;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam logic signed [PRODUCT_W-1:0] SAMPLE_MAX = PRODUCT_W'(127);
  localparam logic signed [PRODUCT_W-1:0] SAMPLE_MIN = -PRODUCT_W'(128);

  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic [FE_LANES-1:0][LEAD_W-1:0] lane_lead_t;

  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
  } frame_t;

  logic [NUM_BANKS-1:0][GAIN_W-1:0] gain_q;
  logic [LAST_STAGE:1] valid_q;
  frame_t [LAST_STAGE:1] frame_q;
  logic [OUT_LEVEL_W-1:0] credit_used_q;
  logic take;
  logic give;
  logic out_push;

  // Stage 1
  dev_t [FE_LANES-1:0] dev_s1;
  logic [FE_LANES-1:0][STAT_W-1:0] scale_s1;
  logic [BANK_W-1:0] bank_s1;
  logic [GAIN_W-1:0] gain_s1;
  lane_lead_t lead_s1;
  logic [FE_LANES-1:0][MANTISSA_W-1:0] mantissa_s1;
  logic [FE_LANES-1:0][GAIN_PART_W-1:0] gain_lo_s1;
  logic [FE_LANES-1:0][GAIN_PART_W-1:0] gain_hi_s1;

  // Stage 2
  lane_lead_t lead_s2;
  logic [FE_LANES-1:0][INDEX_W-1:0] index_s2;
  logic [FE_LANES-1:0][GAIN_PART_W-1:0] gain_lo_s2;
  logic [FE_LANES-1:0][GAIN_PART_W-1:0] gain_hi_s2;
  logic [FE_LANES-1:0][RECIP_W-1:0] recip_s2;
  logic [FE_LANES-1:0][SCALED_W-1:0] scaled_s2;

  // Stage 3
  lane_lead_t lead_s3;
  logic [FE_LANES-1:0][RECIP_W-1:0] recip_s3;
  logic [FE_LANES-1:0][SCALED_W-1:0] scaled_s3;
  logic [FE_LANES-1:0][RECIP_PART_W-1:0] recip_lo_s3;
  logic [FE_LANES-1:0][RECIP_PART_W-1:0] recip_hi_s3;

  // Stage 4
  lane_lead_t lead_s4;
  logic [FE_LANES-1:0][RECIP_PART_W-1:0] recip_lo_s4;
  logic [FE_LANES-1:0][RECIP_PART_W-1:0] recip_hi_s4;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_s4;

  // Stage 5
  lane_lead_t lead_s5;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] product_s5;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] rounded_s5;

  // Stage 6
  lane_lead_t lead_s6;
  logic [FE_LANES-1:0][PRODUCT_W-1:0] rounded_s6;
  nrm_beat_t out_beat_s6;

  // verilator lint_off UNUSEDSIGNAL
  // Credits bound the output FIFO, so its status outputs are only checked.
  logic out_in_ready;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_full;
  logic out_empty;
  // verilator lint_on UNUSEDSIGNAL

  // Store the gain of a committed set
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gain_q[bank] <= '0;
      end else if (ctrl_all_commit.valid && (ctrl_all_commit.bank == BANK_W'(bank))) begin
        gain_q[bank] <= ctrl_all_commit.set.norm_gain;
      end
    end
  end

  // Take a beat only when the output FIFO will have room for it
  assign take = rfi_nrm_valid && nrm_rfi_ready;
  assign give = nrm_dec_valid && dec_nrm_ready;
  assign nrm_rfi_ready = credit_used_q < OUT_LEVEL_W'(OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
    end else if (ctrl_all_clear) begin
      credit_used_q <= '0;
    end else if (take != give) begin
      credit_used_q <= take ? credit_used_q + 1'b1 : credit_used_q - 1'b1;
    end
  end

  // Advance the stage bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else if (take || (valid_q != '0)) begin
      valid_q <= {valid_q[LAST_STAGE-1:1], take};
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      frame_q[1] <= '{
          is_desc: rfi_nrm_beat.is_desc,
          last: rfi_nrm_beat.last,
          desc: rfi_nrm_beat.desc
      };
      dev_s1 <= rfi_nrm_beat.dev;
      scale_s1 <= rfi_nrm_beat.scale;
      bank_s1 <= rfi_nrm_beat.bank;
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        frame_q[stage] <= frame_q[stage-1];
      end
    end
  end

  // Normalize S and start E * G
  assign gain_s1 = gain_q[bank_s1];

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      lead_s1[lane] = '0;
      for (int bit_index = 0; bit_index < STAT_W; bit_index++) begin
        if (scale_s1[lane][bit_index]) begin
          lead_s1[lane] = LEAD_W'(bit_index);
        end
      end
      if (lead_s1[lane] >= LEAD_W'(INDEX_W)) begin
        mantissa_s1[lane] = MANTISSA_W'(scale_s1[lane] >> (lead_s1[lane] - LEAD_W'(INDEX_W)));
      end else begin
        mantissa_s1[lane] = MANTISSA_W'(scale_s1[lane] << (LEAD_W'(INDEX_W) - lead_s1[lane]));
      end
      gain_lo_s1[lane] = GAIN_PART_W'($signed(dev_s1[lane])) *
          GAIN_PART_W'($signed({1'b0, gain_s1[GAIN_HALF_W-1:0]}));
      gain_hi_s1[lane] = GAIN_PART_W'($signed(dev_s1[lane])) *
          GAIN_PART_W'($signed({1'b0, gain_s1[GAIN_W-1:GAIN_HALF_W]}));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      lead_s2 <= lead_s1;
      for (int lane = 0; lane < FE_LANES; lane++) begin
        index_s2[lane] <= mantissa_s1[lane][INDEX_W-1:0];
      end
      gain_lo_s2 <= gain_lo_s1;
      gain_hi_s2 <= gain_hi_s1;
    end
  end

  // Look up R and finish E * G
  for (genvar lane = 0; lane < FE_LANES; lane++) begin : g_recip
    mfrb_norm_recip #(
      .INDEX_W(INDEX_W),
      .RECIP_W(RECIP_W)
    ) u_recip (
      .recip_index(index_s2[lane]),
      .recip_value(recip_s2[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      scaled_s2[lane] = (SCALED_W'($signed(gain_hi_s2[lane])) <<< GAIN_HALF_W) +
          SCALED_W'($signed(gain_lo_s2[lane]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      lead_s3   <= lead_s2;
      recip_s3  <= recip_s2;
      scaled_s3 <= scaled_s2;
    end
  end

  // Start the product with R
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      recip_lo_s3[lane] = RECIP_PART_W'($signed(scaled_s3[lane])) *
          RECIP_PART_W'($signed({1'b0, recip_s3[lane][RECIP_HALF_W-1:0]}));
      recip_hi_s3[lane] = RECIP_PART_W'($signed(scaled_s3[lane])) *
          RECIP_PART_W'($signed({1'b0, recip_s3[lane][RECIP_W-1:RECIP_HALF_W]}));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      lead_s4 <= lead_s3;
      recip_lo_s4 <= recip_lo_s3;
      recip_hi_s4 <= recip_hi_s3;
    end
  end

  // Finish P = E * R * G
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      product_s4[lane] = (PRODUCT_W'($signed(recip_hi_s4[lane])) <<< RECIP_HALF_W) +
          PRODUCT_W'($signed(recip_lo_s4[lane]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      lead_s5 <= lead_s4;
      product_s5 <= product_s4;
    end
  end

  // Add half of the final step
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      rounded_s5[lane] = product_s5[lane] + (PRODUCT_W'(1) << (SHIFT_BASE - 1 + int'(lead_s5[lane])));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      lead_s6 <= lead_s5;
      rounded_s6 <= rounded_s5;
    end
  end

  // Shift and saturate
  always_comb begin
    logic signed [PRODUCT_W-1:0] shifted;
    shifted = '0;
    out_beat_s6 = '0;
    out_beat_s6.is_desc = frame_q[LAST_STAGE].is_desc;
    out_beat_s6.last = frame_q[LAST_STAGE].last;
    out_beat_s6.desc = frame_q[LAST_STAGE].desc;
    if (!frame_q[LAST_STAGE].is_desc) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        shifted = $signed(rounded_s6[lane]) >>> (SHIFT_BASE + int'(lead_s6[lane]));
        if (shifted > SAMPLE_MAX) begin
          out_beat_s6.sample[lane] = SAMPLE_W'(SAMPLE_MAX);
        end else if (shifted < SAMPLE_MIN) begin
          out_beat_s6.sample[lane] = SAMPLE_W'(SAMPLE_MIN);
        end else begin
          out_beat_s6.sample[lane] = SAMPLE_W'(shifted);
        end
      end
    end
  end

  assign out_push = valid_q[LAST_STAGE];

  mfrb_fifo #(
    .WIDTH($bits(nrm_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (out_in_ready),
    .in_data  (out_beat_s6),
    .out_valid(nrm_dec_valid),
    .out_ready(dec_nrm_ready),
    .out_data (nrm_dec_beat),
    .level    (out_level),
    .full     (out_full),
    .empty    (out_empty)
  );

  assign nrm_ctrl_idle = (credit_used_q == '0) && (valid_q == '0);

endmodule
