// Trial unit types and constants

package mfrb_trial_pkg;

  import mfrb_pkg::*;
  import mfrb_box_tab_pkg::SEED_WAIT_MAX;
  import mfrb_box_tab_pkg::GAP_SPAN_MAX;
  import mfrb_box_tab_pkg::GAP_SPAN;

  // verilator lint_off UNUSEDPARAM
  // The checker and the submodules each use a part of these constants.

  // Rows, groups and beats
  localparam int unsigned NUM_TRIALS = 2 * NUM_DELAYS;
  localparam int unsigned TRIAL_W = $clog2(NUM_TRIALS);
  localparam int unsigned GROUP_ROWS = 32;
  localparam int unsigned GROUP_ROW_W = $clog2(GROUP_ROWS);
  localparam int unsigned NUM_GROUPS = NUM_TRIALS / GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);
  localparam int unsigned TRL_LANES = 8;
  localparam int unsigned TRL_BEATS = BLOCK_LEN / TRL_LANES;
  localparam int unsigned TRL_BEAT_W = $clog2(TRL_BEATS);
  localparam int unsigned LANE_W = $clog2(TRL_LANES);

  // Block contexts in flight
  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);

  // Plane geometry
  localparam int unsigned PLANE_SLOT_W = 2;
  localparam int unsigned GROUP_BEATS = GROUP_ROWS * BLOCK_LEN / MEM_BEAT_BYTES;
  localparam int unsigned GROUP_BEAT_W = $clog2(GROUP_BEATS);
  localparam int unsigned PREV_SLOTS = 2;
  localparam int unsigned PREV_LEN = PREV_SLOTS * BLOCK_LEN;

  // Row statistics
  localparam int unsigned TRIAL_MEAN_SHIFT = 4;
  localparam int unsigned TRIAL_CLIP = 4;
  localparam int unsigned TRIAL_WARM_BLOCKS = 4;
  localparam int unsigned TRIAL_MEAN_LIMIT = 4;
  localparam int unsigned TRIAL_QUANT_SHIFT = 9;
  localparam int unsigned TRIAL_QUANT_TARGET = 27;
  localparam int unsigned TRIAL_OUTLIERS = 2;
  localparam int unsigned TRIAL_WIDE_SHIFT = 4;
  localparam int unsigned TRIAL_HOLD_MAX = 15;
  localparam int unsigned HOLD_W = $clog2(TRIAL_HOLD_MAX + 1);
  localparam int unsigned WARM_W = $clog2(TRIAL_WARM_BLOCKS);
  localparam int unsigned SCALE_FLOOR = 16;
  localparam int unsigned SNR_GAIN = 817;
  localparam int unsigned STATS_W = 16;
  localparam int unsigned WORD_FRAC = 4;
  localparam int unsigned LEAD_W = $clog2(STATS_W);
  localparam int unsigned RECIP_PRODUCT_W = 19;

  // Blocks since the epoch, saturated above the longest seed wait
  localparam int unsigned EPOCH_W = SEQ_W - BLOCK_LEN_W;
  localparam int unsigned AGE_W = $clog2(SEED_WAIT_MAX + 1);

  // Full-rate samples from the last missing sample to a block end, saturated
  // above the longest span
  localparam int unsigned GAP_DIST_W = $clog2(GAP_SPAN_MAX + 1);

  // Shortest span of any group. Two gaps with fewer samples than this between
  // them make every group gapped at every block end in between, so joining
  // them changes no block.
  function automatic int unsigned gap_span_min();
    int unsigned span = GAP_SPAN_MAX;
    foreach (GAP_SPAN[group]) begin
      if (GAP_SPAN[group] < span) begin
        span = GAP_SPAN[group];
      end
    end
    return span;
  endfunction

  localparam int unsigned GAP_SPAN_MIN = gap_span_min();

  // Pending gaps a beam. Gaps kept apart start at least GAP_SPAN_MIN + 1
  // samples apart, and the ring writer stays less than 2^15 samples ahead of
  // the trial unit, so 2^15 / 64 entries hold every gap that can be pending.
  localparam int unsigned GAP_DEPTH = (1 << 15) / (GAP_SPAN_MIN + 1);
  localparam int unsigned GAP_PTR_W = $clog2(GAP_DEPTH);

  // Companded code and boxcar words
  localparam int unsigned CODE_W = 8;
  localparam int unsigned CODE_MANT = 4;
  localparam int unsigned VALUE_W = 12;
  localparam int unsigned SNR_W = 16;
  localparam int unsigned BOX_SUM_W = 18;
  localparam int unsigned BOX_SCALE_W = 16;
  localparam int unsigned NUM_WIDTHS = 12;
  localparam int unsigned WIDTH_W = 4;
  localparam int unsigned SAMPLE_W = $clog2(BLOCK_LEN);

  // verilator lint_on UNUSEDPARAM

  typedef logic signed [FDMT_WORD_W-1:0] row_word_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [BOX_SUM_W-1:0] box_sum_t;

  // Row statistics state of a beam, pass and row group. The low bits of a
  // warm state count the warm blocks done.
  typedef enum logic [2:0] {
    GROUP_EMPTY = 3'd0,
    GROUP_VALID = 3'd1,
    GROUP_WARM0 = 3'd4,
    GROUP_WARM1 = 3'd5,
    GROUP_WARM2 = 3'd6,
    GROUP_WARM3 = 3'd7
  } group_state_e;

  // Row held in the input FIFO
  typedef struct packed {
    logic [CTX_W-1:0] tag;
    logic [ROW_W-1:0] row;
    logic last;
    logic [BLOCK_LEN-1:0][FDMT_WORD_W-1:0] sample;
  } trl_row_t;

  // Settings of one block, fixed when its first row arrives
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0] start;
    logic first;
    logic [EPOCH_COUNT_W-1:0] epoch_count;
    blk_cfg_t cfg;
    logic [NUM_BANKS-1:0][SNR_W-1:0] trial_thresh;
    logic [NUM_BANKS-1:0][SNR_W-1:0] trig_thresh;
    logic [BLOCK_LEN-1:0][BANK_W-1:0] sample_bank;
    logic [AGE_W-1:0] age;
    logic [GAP_DIST_W-1:0] gap_dist;
  } trl_ctx_t;

  // Row position carried with every beat, quiet while the group warms up
  typedef struct packed {
    logic [CTX_W-1:0] tag;
    logic [ROW_W-1:0] row;
    logic last;
    logic quiet;
    logic [TRL_BEAT_W-1:0] beat;
  } trl_info_t;

  // Best boxcar of a row block
  typedef struct packed {
    logic hit;
    logic [SNR_W-1:0] snr;
    logic [SAMPLE_W-1:0] sample;
    logic [WIDTH_W-1:0] width;
  } trl_peak_t;

  // Last full-rate sample of a block. The start is a multiple of BLOCK_LEN,
  // so the result needs a shift and no adder.
  function automatic logic [SEQ_W-1:0] block_last_seq(logic [SEQ_W-1:0] start,
                                                      logic [PASS_W-1:0] pass);
    return (start << pass) | ((SEQ_W'(BLOCK_LEN) << pass) - SEQ_W'(1));
  endfunction

  // Magnitude of a word, one bit wider for the most negative word
  function automatic logic [SNR_W:0] code_magnitude(logic signed [SNR_W-1:0] word);
    return word[SNR_W-1] ? -{word[SNR_W-1], word} : {1'b0, word};
  endfunction

  // Encode a word with code scale 0, given as its sign and magnitude
  function automatic logic [CODE_W-1:0] code_encode_magnitude(logic negative,
                                                              logic [SNR_W:0] magnitude);
    // verilator lint_off UNUSEDSIGNAL
    // A rounded level lies in 16 to 31, so its low bits are the mantissa.
    logic [SNR_W:0] level;
    // verilator lint_on UNUSEDSIGNAL
    logic [2:0] exponent;
    logic [CODE_MANT-1:0] mantissa;
    logic found;

    exponent = 3'd7;
    mantissa = 4'd15;
    found = 1'b0;
    if (magnitude < (SNR_W + 1)'(16)) begin
      exponent = 3'd0;
      mantissa = magnitude[CODE_MANT-1:0];
      found = 1'b1;
    end else if (magnitude < (SNR_W + 1)'(32)) begin
      exponent = 3'd1;
      mantissa = magnitude[CODE_MANT-1:0];
      found = 1'b1;
    end

    // Round to the nearest level and a tie to the even one, as the ring code
    // does. A magnitude of exactly 31.5 levels rounds to 32 under either rule,
    // so the limit of each exponent is unchanged.
    for (int e = 2; e <= 7; e++) begin
      if (!found && (magnitude < (SNR_W + 1)'((1 << (e + 4)) - (1 << (e - 2))))) begin
        level = (magnitude + (SNR_W + 1)'((1 << (e - 2)) - 1) +
                 (SNR_W + 1)'(magnitude[e-1])) >> (e - 1);
        exponent = 3'(e);
        mantissa = level[CODE_MANT-1:0];
        found = 1'b1;
      end
    end
    return {negative && ({exponent, mantissa} != '0), exponent, mantissa};
  endfunction

  // Decode a byte with code scale 0
  function automatic value_t code_decode(logic [CODE_W-1:0] code);
    logic [VALUE_W-1:0] magnitude;
    logic [2:0] exponent;

    exponent = code[6:4];
    if (exponent == '0) begin
      magnitude = VALUE_W'(code[3:0]);
    end else begin
      magnitude = VALUE_W'({1'b1, code[3:0]}) << (exponent - 3'd1);
    end
    return code[7] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

endpackage
