// Companded ring encoder

module mfrb_fdmt_off_code
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::*;
#(
  parameter int unsigned WORDS = 64
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                clear,
  input  logic                                in_valid,
  input  logic [SCALE_W-1:0]                  in_scale,
  input  logic [  WORDS-1:0][FDMT_WORD_W-1:0] in_word,
  output logic                                out_valid,
  output logic [  WORDS-1:0][     CODE_W-1:0] out_code
);

  localparam int unsigned EXP_COUNT = 7;
  localparam int unsigned EXP_W = 3;
  localparam int unsigned MAG_W = FDMT_WORD_W;
  localparam int unsigned LIMIT_W = MAG_W + 2;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned MANT_W = 4;
  localparam logic [LEVEL_W-1:0] LINEAR_LEVELS = LEVEL_W'(16);
  localparam logic [LEVEL_W-1:0] EXP_BASE = LEVEL_W'(16);
  localparam logic [EXP_W-1:0] EXP_SAT = EXP_W'(7);
  localparam logic [MANT_W-1:0] MANT_SAT = MANT_W'(15);

  logic [EXP_COUNT:1][LIMIT_W-1:0] limit;
  logic                            valid_s0_q;
  logic [SCALE_W-1:0]              scale_s0_q;
  logic [  WORDS-1:0][  MAG_W-1:0] word_s0_q;
  logic                            valid_s1_q;
  logic [  WORDS-1:0]              sign_s1_q;
  logic [  WORDS-1:0][  MAG_W-1:0] mag_s1_q;
  logic [  WORDS-1:0][  EXP_W-1:0] exp_s1_q;
  logic [  WORDS-1:0]              sat_s1_q;
  logic [SCALE_W-1:0]              scale_s1_q;
  logic                            valid_s2_q;
  logic [  WORDS-1:0][ CODE_W-1:0] code_s2_q;

  // Register the words first, because the input rows come straight from the
  // engine's input port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
    end else if (clear) begin
      valid_s0_q <= 1'b0;
    end else if (in_valid || valid_s0_q) begin
      valid_s0_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      scale_s0_q <= in_scale;
      word_s0_q  <= in_word;
    end
  end

  // Form the level limits of each exponent. An exponent e fits when the
  // rounded quotient stays below 32, that is a < 63 * 2^(G+e-2), or a < 32
  // when G+e-1 is zero.
  always_comb begin
    for (int e = 1; e <= EXP_COUNT; e++) begin
      if (scale_s0_q == '0 && e == 1) begin
        limit[e] = LIMIT_W'(32);
      end else begin
        limit[e] = LIMIT_W'(63) << (int'(scale_s0_q) + e - 2);
      end
    end
  end

  // Compare against every limit and pick the first exponent that fits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
    end else if (valid_s0_q || valid_s1_q) begin
      valid_s1_q <= valid_s0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      scale_s1_q <= scale_s0_q;
      for (int w = 0; w < WORDS; w++) begin
        logic signed [  MAG_W-1:0] word;
        logic        [LIMIT_W-1:0] mag;
        logic        [EXP_COUNT:1] fits;

        word = $signed(word_s0_q[w]);
        mag  = (word < 0) ? LIMIT_W'(-int'(word)) : LIMIT_W'(word);
        for (int e = 1; e <= EXP_COUNT; e++) begin
          fits[e] = mag < limit[e];
        end
        exp_s1_q[w] <= EXP_SAT;
        for (int e = EXP_COUNT; e >= 1; e--) begin
          if (fits[e]) exp_s1_q[w] <= EXP_W'(e);
        end
        sat_s1_q[w]  <= fits == '0;
        sign_s1_q[w] <= word < 0;
        mag_s1_q[w]  <= MAG_W'(mag);
      end
    end
  end

  // Round the magnitude at the chosen exponent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else if (clear) begin
      valid_s2_q <= 1'b0;
    end else if (valid_s1_q || valid_s2_q) begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      for (int w = 0; w < WORDS; w++) begin
        logic [SHIFT_W-1:0] shift;
        logic [LEVEL_W-1:0] half_level;
        logic [  MAG_W-1:0] below_half;
        logic               round_up;
        logic [LEVEL_W-1:0] level;
        logic [  EXP_W-1:0] exp_code;
        logic [ MANT_W-1:0] mant;

        // Round to the nearest level and a tie to the even one. Rounding ties
        // up would move every word away from zero by half a word on average,
        // which raises the row noise more than a bright pulse. The chosen
        // exponent keeps a >> (s - 1) below 63, so six bits hold every level
        // that is used.
        shift = SHIFT_W'(scale_s1_q) + SHIFT_W'(exp_s1_q[w]) - 1'b1;
        half_level = LEVEL_W'(mag_s1_q[w] >> (shift - 1'b1));
        below_half = mag_s1_q[w] & ((MAG_W'(1) << (shift - 1'b1)) - 1'b1);
        round_up = half_level[0] && (below_half != '0 || half_level[1]);
        if (shift == '0) begin
          level = LEVEL_W'(mag_s1_q[w]);
        end else begin
          level = (half_level >> 1) + LEVEL_W'(round_up);
        end
        if (sat_s1_q[w]) begin
          exp_code = EXP_SAT;
          mant = MANT_SAT;
        end else if (exp_s1_q[w] == EXP_W'(1) && level < LINEAR_LEVELS) begin
          exp_code = '0;
          mant = MANT_W'(level);
        end else begin
          exp_code = exp_s1_q[w];
          mant = MANT_W'(level - EXP_BASE);
        end
        code_s2_q[w] <= {sign_s1_q[w] && (exp_code != '0 || mant != '0), exp_code, mant};
      end
    end
  end

  assign out_valid = valid_s2_q;
  assign out_code  = code_s2_q;

endmodule
