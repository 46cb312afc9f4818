// Trial boxcar sums

module mfrb_trial_box_sum
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
  import mfrb_box_tab_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic                                        ctrl_all_clear,
  input  logic                                        snr_box_valid,
  input  trl_info_t                                   snr_box_info,
  input  value_t    [ TRL_LANES-1:0]                  snr_box_value,
  input  logic      [  PREV_LEN-1:0][     CODE_W-1:0] buf_box_code,
  output logic                                        sum_lane_valid_s5,
  output logic                                        sum_lane_valid_s6,
  output logic                                        sum_lane_valid_s7,
  output box_sum_t  [ TRL_LANES-1:0][ NUM_WIDTHS-1:0] sum_lane_sum_s5,
  output logic      [NUM_WIDTHS-1:0][BOX_SCALE_W-1:0] sum_lane_scale_s5,
  output logic                                        box_peak_valid,
  output trl_info_t                                   box_peak_info,
  output logic                                        box_ctrl_busy
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned SCAN_LEN = PREV_LEN + 1;
  localparam int unsigned BOX_ROW_W = $clog2(BOX_ROWS);

  typedef box_sum_t [SCAN_LEN-1:0] scan_t;
  typedef logic [NUM_WIDTHS-1:0][BOX_SCALE_W-1:0] scale_row_t;

  // Scaling constants of every scale group
  function automatic scale_row_t scale_row(int unsigned group);
    scale_row_t entry;
    for (int w = 0; w < NUM_WIDTHS; w++) begin
      entry[w] = BOX_SCALE_W'(BOX_SCALE[group*NUM_WIDTHS+w]);
    end
    return entry;
  endfunction

  // Suffix scan step over the earlier samples
  function automatic scan_t scan_step(scan_t values, int unsigned span);
    scan_t result;
    for (int index = 0; index < SCAN_LEN; index++) begin
      result[index] = values[index];
      if (index + span < SCAN_LEN) begin
        result[index] = values[index] + values[index+span];
      end
    end
    return result;
  endfunction

  logic [STAGES:1] valid_q;
  trl_info_t [STAGES:1] info_q;

  scan_t tail_s1;
  scan_t tail_s2;
  scan_t tail_s3;
  scan_t tail_s4;
  scan_t tail_next_s1;
  scan_t tail_next_s2;
  scan_t tail_next_s3;
  scale_row_t scale_s5;

  box_sum_t [TRL_LANES-1:0] value_s1;
  box_sum_t [TRL_LANES-1:0] scan_s1;
  box_sum_t [TRL_LANES-1:0] scan_s2;
  box_sum_t [TRL_LANES-1:0] local_s3;
  box_sum_t [TRL_LANES-1:0] prefix_s3;
  box_sum_t carry_in_s3;
  box_sum_t carry_q;
  box_sum_t [TRL_LANES-1:0] prefix_s4;
  box_sum_t [BLOCK_LEN-1:0] current_q;
  box_sum_t [TRL_LANES-1:0][NUM_WIDTHS-1:0] sum_s4;
  box_sum_t [TRL_LANES-1:0][NUM_WIDTHS-1:0] sum_s5;

  // Advance the stage bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], snr_box_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (snr_box_valid) begin
      info_q[1] <= snr_box_info;
    end
  end

  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  // Decode the earlier samples with the first beat of a row. Entry m holds
  // earlier sample m - 64, and entry 0 is left at zero because no width
  // reaches it.
  always_ff @(posedge clk) begin
    if (snr_box_valid && (snr_box_info.beat == '0)) begin
      tail_s1[0] <= '0;
      for (int index = 1; index < PREV_LEN; index++) begin
        tail_s1[index] <= BOX_SUM_W'(code_decode(buf_box_code[index]));
      end
      tail_s1[PREV_LEN] <= '0;
    end
  end

  // Sum every suffix in three steps of two levels
  assign tail_next_s1 = scan_step(scan_step(tail_s1, 1), 2);
  assign tail_next_s2 = scan_step(scan_step(tail_s2, 4), 8);
  assign tail_next_s3 = scan_step(scan_step(tail_s3, 16), 32);

  always_ff @(posedge clk) begin
    if (valid_q[1] && (info_q[1].beat == '0)) begin
      tail_s2 <= tail_next_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2] && (info_q[2].beat == '0)) begin
      tail_s3 <= tail_next_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3] && (info_q[3].beat == '0)) begin
      tail_s4 <= tail_next_s3;
    end
  end

  // Prefix sums within the beat
  always_ff @(posedge clk) begin
    if (snr_box_valid) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        value_s1[lane] <= BOX_SUM_W'(snr_box_value[lane]);
      end
    end
  end

  always_comb begin
    box_sum_t [TRL_LANES-1:0] level_one;
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      level_one[lane] = value_s1[lane] + ((lane >= 1) ? value_s1[lane-1] : '0);
    end
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      scan_s1[lane] = level_one[lane] + ((lane >= 2) ? level_one[lane-2] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      scan_s2 <= scan_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < TRL_LANES; lane++) begin
        local_s3[lane] <= scan_s2[lane] + ((lane >= 4) ? scan_s2[lane-4] : '0);
      end
    end
  end

  // Carry the running sum from beat to beat
  assign carry_in_s3 = (info_q[3].beat == '0) ? '0 : carry_q;

  always_comb begin
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      prefix_s3[lane] = local_s3[lane] + carry_in_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      carry_q <= prefix_s3[TRL_LANES-1];
      prefix_s4 <= prefix_s3;
      current_q[TRL_LANES*info_q[3].beat+:TRL_LANES] <= prefix_s3;
    end
  end

  // Subtract the prefix one width back. An earlier sample's entry is a
  // negated suffix sum, so it is added instead.
  always_comb begin
    for (int lane = 0; lane < TRL_LANES; lane++) begin
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        box_sum_t back;
        logic earlier;
        back = '0;
        earlier = 1'b0;
        for (int beat = 0; beat < TRL_BEATS; beat++) begin
          int position;
          position = PREV_LEN + TRL_LANES * beat + lane - int'(BOX_WIDTH[w]);
          if (info_q[4].beat == TRL_BEAT_W'(beat)) begin
            if (position >= int'(PREV_LEN)) begin
              back = current_q[position-PREV_LEN];
            end else begin
              back = tail_s4[position+1];
              earlier = 1'b1;
            end
          end
        end
        sum_s4[lane][w] = earlier ? prefix_s4[lane] + back : prefix_s4[lane] - back;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      sum_s5 <= sum_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4] && (info_q[4].beat == '0)) begin
      scale_s5 <= scale_row(int'(info_q[4].row[TRIAL_W-1:BOX_ROW_W]));
    end
  end

  // Hand the sums and scales to the lanes
  assign sum_lane_valid_s5 = valid_q[5];
  assign sum_lane_valid_s6 = valid_q[6];
  assign sum_lane_valid_s7 = valid_q[7];
  assign sum_lane_sum_s5 = sum_s5;
  assign sum_lane_scale_s5 = scale_s5;

  assign box_peak_valid = valid_q[STAGES];
  assign box_peak_info = info_q[STAGES];
  assign box_ctrl_busy = valid_q != '0;

endmodule
