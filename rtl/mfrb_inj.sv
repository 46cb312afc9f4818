// Dispersed-pulse injector

module mfrb_inj
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::INJ_FRAC_W;
  import mfrb_fdmt_tab_pkg::INJ_CHAN_FRAC;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_all_clear,
  input  cfg_commit_t                 ctrl_all_commit,
  input  bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  input  logic                        nrm_inj_valid,
  input  nrm_beat_t                   nrm_inj_beat,
  output logic                        inj_nrm_ready,
  output logic                        inj_dec_valid,
  output nrm_beat_t                   inj_dec_beat,
  input  logic                        dec_inj_ready,
  output logic                        inj_ctrl_idle
);

  localparam int unsigned TRIALS = 2 * NUM_DELAYS;
  localparam int unsigned SWEEP_W = $clog2(4 * NUM_DELAYS);
  localparam int unsigned TRIAL_CALC_W = DM_W + 3;
  localparam int unsigned FRAC_HALF_W = INJ_FRAC_W / 2;
  localparam int unsigned EDGE_FRAC_W = INJ_FRAC_W + 1;
  localparam int unsigned EDGES = FE_LANES + 1;
  localparam int unsigned PART_W = SWEEP_W + FRAC_HALF_W;
  localparam int unsigned PART_HIGH_W = SWEEP_W + EDGE_FRAC_W - FRAC_HALF_W;
  localparam int unsigned SUM_W = SWEEP_W + INJ_FRAC_W + 1;
  localparam int unsigned BOUND_W = SWEEP_W + 2;
  localparam int unsigned HALF_SEQ_W = SEQ_W / 2;
  localparam int unsigned WIDTH_W = 7;
  localparam int unsigned AMP_W = 8;
  localparam int unsigned TOTAL_W = AMP_W + $clog2(NUM_INJ);
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned VALUE_W = TOTAL_W + 2;
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam logic [EDGE_FRAC_W-1:0] FRAC_TOP = EDGE_FRAC_W'(1) << INJ_FRAC_W;
  localparam logic [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (INJ_FRAC_W - 1);

  // Program as stored in a bank, with its sweep in full-rate samples
  typedef struct packed {
    logic live;
    logic [INJ_BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] start;
    logic [SWEEP_W-1:0] sweep;
    logic [WIDTH_W-1:0] width;
    logic [AMP_W-1:0] amplitude;
  } program_t;

  // Spectrum time against the start, low half
  typedef struct packed {
    logic live;
    logic borrow;
    logic [HALF_SEQ_W-1:0] diff_low;
    logic [HALF_SEQ_W-1:0] start_high;
    logic [SWEEP_W-1:0] sweep;
    logic [WIDTH_W-1:0] width;
    logic [AMP_W-1:0] amplitude;
  } early_t;

  // High half and window bounds
  typedef struct packed {
    logic live;
    logic low_uniform;
    logic low_sign;
    logic [HALF_SEQ_W-1:0] diff_high;
    logic [BOUND_W-1:0] lower;
    logic [BOUND_W-1:0] upper;
    logic [SWEEP_W-1:0] sweep;
    logic [AMP_W-1:0] amplitude;
  } middle_t;

  // Channel window of one program for the whole spectrum
  typedef struct packed {
    logic live;
    logic [BOUND_W-1:0] lower;
    logic [BOUND_W-1:0] upper;
    logic [AMP_W-1:0] amplitude;
  } window_t;

  typedef struct packed {
    logic is_desc;
    logic last;
    logic buffer;
    fe_desc_t desc;
    logic [FE_BEAT_W-1:0] index;
    logic [FE_LANES-1:0][SAMPLE_W-1:0] sample;
  } stage_t;

  logic ready_q;
  logic in_take;
  logic entry_valid_q;
  nrm_beat_t entry_beat_q;
  logic entry_ready;
  logic skid_valid_q;
  nrm_beat_t skid_beat_q;
  logic skid_load;
  bank_info_t [NUM_BANKS-1:0] bank_info_q;
  program_t [NUM_INJ-1:0] commit_program;
  program_t [NUM_BANKS-1:0][NUM_INJ-1:0] bank_q;
  logic [NUM_BANKS-1:0] bank_zero_dm_q;
  logic [LAST_STAGE:1] valid_q;
  stage_t [LAST_STAGE:1] stage_q;
  logic [6:1] desc_at;
  logic [7:4] data_at;
  logic [FE_BEAT_W-1:0] beat_count_q;
  logic take;
  logic zdm_admit_desc_ok;
  logic zdm_admit_beat_ok;
  logic zdm_admit_buffer;
  logic zdm_ctrl_idle;
  logic zero_dm_s1;

  // Descriptor stages
  logic [BANK_W-1:0] sel_bank_s1;
  program_t [NUM_INJ-1:0] program_s2;
  early_t [NUM_INJ-1:0] early_s2;
  early_t [NUM_INJ-1:0] early_s3;
  middle_t [NUM_INJ-1:0] middle_s3;
  middle_t [NUM_INJ-1:0] middle_s4;
  window_t [NUM_INJ-1:0] window_s4;
  window_t [NUM_INJ-1:0] window_s5;
  window_t [NUM_INJ-1:0] window_s6;
  window_t [NUM_INJ-1:0] window_s7;
  logic [NUM_INJ-1:0][SWEEP_W-1:0] sweep_s5;

  // Data stages
  logic [EDGES-1:0][EDGE_FRAC_W-1:0] frac_s4;
  logic [EDGES-1:0][EDGE_FRAC_W-1:0] frac_s5;
  logic [NUM_INJ-1:0][EDGES-1:0][PART_W-1:0] part_low_s5;
  logic [NUM_INJ-1:0][EDGES-1:0][PART_HIGH_W-1:0] part_high_s5;
  logic [NUM_INJ-1:0][EDGES-1:0][PART_W-1:0] part_low_s6;
  logic [NUM_INJ-1:0][EDGES-1:0][PART_HIGH_W-1:0] part_high_s6;
  logic [NUM_INJ-1:0][EDGES-1:0][SWEEP_W-1:0] offset_s6;
  logic [NUM_INJ-1:0][EDGES-1:0][SWEEP_W-1:0] offset_s7;
  logic [FE_LANES-1:0][TOTAL_W-1:0] total_s7;
  logic [FE_LANES-1:0][TOTAL_W-1:0] total_s8;
  logic fill_valid_s8;
  logic [FE_LANES-1:0][VALUE_W-1:0] fill_value_s8;

  // Output FIFO
  logic out_push;
  nrm_beat_t out_beat;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_empty;

  // verilator lint_off UNUSEDSIGNAL
  // Credits bound the output FIFO, so these status outputs are only checked.
  logic out_in_ready;
  logic out_full;
  // verilator lint_on UNUSEDSIGNAL

  // Full-rate sweep of a trial, zero past the last trial
  function automatic logic [SWEEP_W-1:0] sweep_of(input logic [DM_W-1:0] trial);
    logic [TRIAL_CALC_W-1:0] wide;
    wide = TRIAL_CALC_W'(trial);
    if (wide < TRIAL_CALC_W'(NUM_DELAYS)) begin
      return SWEEP_W'(wide);
    end else if (wide < TRIAL_CALC_W'(3 * NUM_DELAYS / 2)) begin
      return SWEEP_W'((wide << 1) - TRIAL_CALC_W'(NUM_DELAYS));
    end else if (wide < TRIAL_CALC_W'(TRIALS)) begin
      return SWEEP_W'((wide << 2) - TRIAL_CALC_W'(4 * NUM_DELAYS));
    end
    return '0;
  endfunction

  // Prepare the programs of a committed set
  always_comb begin
    inj_prog_t committed;
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      committed = inj_prog_t'(ctrl_all_commit.set.inj[prog]);
      commit_program[prog].live = committed.enable && (committed.width != '0) &&
          (TRIAL_CALC_W'(committed.dm) < TRIAL_CALC_W'(TRIALS));
      commit_program[prog].beam = committed.beam;
      commit_program[prog].start = committed.start;
      commit_program[prog].sweep = sweep_of(committed.dm);
      commit_program[prog].width = committed.width;
      commit_program[prog].amplitude = committed.amplitude;
    end
  end

  // Store them in their bank with the zero-DM enable of the set
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[bank] <= '0;
        bank_zero_dm_q[bank] <= 1'b0;
      end else if (ctrl_all_commit.valid && (ctrl_all_commit.bank == BANK_W'(bank))) begin
        bank_q[bank] <= commit_program;
        bank_zero_dm_q[bank] <= ctrl_all_commit.set.rfi_zdm_en;
      end
    end
  end

  // Register the input beat, with a skid entry behind it, so that the bank
  // selection starts from a flop. Ready is a flop as well and is low in reset.
  assign inj_nrm_ready = ready_q;
  assign in_take = nrm_inj_valid && ready_q;
  assign skid_load = in_take && entry_valid_q && !take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      entry_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      ready_q <= 1'b1;
      entry_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (in_take || take || !ready_q) begin
      ready_q <= !skid_load && (take || !skid_valid_q);
      entry_valid_q <= in_take || skid_valid_q || (entry_valid_q && !take);
      skid_valid_q <= skid_load || (skid_valid_q && !take);
    end
  end

  always_ff @(posedge clk) begin
    if ((in_take || skid_valid_q) && (take || !entry_valid_q)) begin
      entry_beat_q <= skid_valid_q ? skid_beat_q : nrm_inj_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_beat_q <= nrm_inj_beat;
    end
  end

  // Move a beat on only when its spectrum buffer or the item queue has room
  assign entry_ready = entry_beat_q.is_desc ? zdm_admit_desc_ok : zdm_admit_beat_ok;
  assign take = entry_valid_q && entry_ready;

  // Number the data beats of a spectrum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (ctrl_all_clear) begin
      beat_count_q <= '0;
    end else if (take) begin
      beat_count_q <= entry_beat_q.is_desc ? '0 : beat_count_q + 1'b1;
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
      stage_q[1].is_desc <= entry_beat_q.is_desc;
      stage_q[1].last <= entry_beat_q.last;
      stage_q[1].buffer <= zdm_admit_buffer;
      stage_q[1].desc <= entry_beat_q.desc;
      stage_q[1].index <= entry_beat_q.is_desc ? '0 : beat_count_q;
      stage_q[1].sample <= entry_beat_q.sample;
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int stage = 1; stage <= 6; stage++) begin
      desc_at[stage] = valid_q[stage] && stage_q[stage].is_desc;
    end
    for (int stage = 4; stage <= 7; stage++) begin
      data_at[stage] = valid_q[stage] && !stage_q[stage].is_desc;
    end
  end

  // Copy the bank table, so that the selection starts from flops. The copy
  // changes in the same cycle as the programs of a commit, so a bank never
  // shows as valid before its programs are stored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_info_q <= '0;
    end else if (bank_info_q != ctrl_all_bank_info) begin
      bank_info_q <= ctrl_all_bank_info;
    end
  end

  // Choose the bank of the spectrum
  mfrb_bank_sel u_bank_sel (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_enable_s0 (take && entry_beat_q.is_desc),
    .sel_seq_s0    (entry_beat_q.desc.seq),
    .ctrl_bank_info(bank_info_q),
    .sel_bank_s1   (sel_bank_s1)
  );

  // The descriptor registers below change only when a descriptor moves on,
  // so the data beats behind it read the values of their own spectrum.

  // Read the programs of the bank
  always_ff @(posedge clk) begin
    if (desc_at[1]) begin
      program_s2 <= bank_q[sel_bank_s1];
    end
  end

  // Subtract the low halves of time and start
  always_comb begin
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      early_s2[prog].live = program_s2[prog].live &&
          (program_s2[prog].beam == INJ_BEAM_W'(stage_q[2].desc.beam));
      {early_s2[prog].borrow, early_s2[prog].diff_low} =
          {1'b0, stage_q[2].desc.seq[HALF_SEQ_W-1:0]} -
          {1'b0, program_s2[prog].start[HALF_SEQ_W-1:0]};
      early_s2[prog].start_high = program_s2[prog].start[SEQ_W-1:HALF_SEQ_W];
      early_s2[prog].sweep = program_s2[prog].sweep;
      early_s2[prog].width = program_s2[prog].width;
      early_s2[prog].amplitude = program_s2[prog].amplitude;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_at[2]) begin
      early_s3 <= early_s2;
    end
  end

  // Finish the difference and bound the channel offsets
  always_comb begin
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      middle_s3[prog].live = early_s3[prog].live;
      middle_s3[prog].low_uniform = (early_s3[prog].diff_low[HALF_SEQ_W-1:SWEEP_W] == '0) ||
          (early_s3[prog].diff_low[HALF_SEQ_W-1:SWEEP_W] == '1);
      middle_s3[prog].low_sign = early_s3[prog].diff_low[HALF_SEQ_W-1];
      middle_s3[prog].diff_high = stage_q[3].desc.seq[SEQ_W-1:HALF_SEQ_W] -
          early_s3[prog].start_high - HALF_SEQ_W'(early_s3[prog].borrow);
      middle_s3[prog].lower = BOUND_W'(0) - early_s3[prog].diff_low[BOUND_W-1:0];
      middle_s3[prog].upper = BOUND_W'(early_s3[prog].width) - early_s3[prog].diff_low[BOUND_W-1:0];
      middle_s3[prog].sweep = early_s3[prog].sweep;
      middle_s3[prog].amplitude = early_s3[prog].amplitude;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_at[3]) begin
      middle_s4 <= middle_s3;
    end
  end

  // Drop a program whose pulse is too far from this spectrum. The bounds
  // are exact only while the difference fits in BOUND_W - 1 signed bits.
  always_comb begin
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      window_s4[prog].live = middle_s4[prog].live && middle_s4[prog].low_uniform &&
          (middle_s4[prog].diff_high == {HALF_SEQ_W{middle_s4[prog].low_sign}});
      window_s4[prog].lower = middle_s4[prog].lower;
      window_s4[prog].upper = middle_s4[prog].upper;
      window_s4[prog].amplitude = middle_s4[prog].amplitude;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_at[4]) begin
      window_s5 <= window_s4;
      for (int prog = 0; prog < NUM_INJ; prog++) begin
        sweep_s5[prog] <= middle_s4[prog].sweep;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_at[5]) begin
      window_s6 <= window_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_at[6]) begin
      window_s7 <= window_s6;
    end
  end

  // Look up the fractions at the lower edge of every channel and of the next
  // beat. The edge above the top channel is the upper edge of the band, which
  // needs the extra bit for K = 2^20.
  always_comb begin
    int unsigned channel;
    channel = 0;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      channel = int'(stage_q[4].index) * FE_LANES + edge_index;
      if (channel < NUM_CHANNELS) begin
        frac_s4[edge_index] = EDGE_FRAC_W'(INJ_CHAN_FRAC[channel]);
      end else begin
        frac_s4[edge_index] = FRAC_TOP;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_at[4]) begin
      frac_s5 <= frac_s4;
    end
  end

  // Multiply sweep and fraction in two halves
  always_comb begin
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
        part_low_s5[prog][edge_index] = PART_W'(sweep_s5[prog]) *
            PART_W'(frac_s5[edge_index][FRAC_HALF_W-1:0]);
        part_high_s5[prog][edge_index] = PART_HIGH_W'(sweep_s5[prog]) *
            PART_HIGH_W'(frac_s5[edge_index][EDGE_FRAC_W-1:FRAC_HALF_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_at[5]) begin
      part_low_s6  <= part_low_s5;
      part_high_s6 <= part_high_s5;
    end
  end

  // Round the edge offsets
  always_comb begin
    logic [SUM_W-1:0] product;
    product = '0;
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
        product = (SUM_W'(part_high_s6[prog][edge_index]) << FRAC_HALF_W) +
            SUM_W'(part_low_s6[prog][edge_index]) + ROUND_HALF;
        offset_s6[prog][edge_index] = SWEEP_W'(product >> INJ_FRAC_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_at[6]) begin
      offset_s7 <= offset_s6;
    end
  end

  // Sum the amplitudes of the programs whose window meets the channel
  always_comb begin
    logic signed [BOUND_W-1:0] offset_lower_edge;
    logic signed [BOUND_W-1:0] offset_upper_edge;
    logic hit;
    offset_lower_edge = '0;
    offset_upper_edge = '0;
    hit = 1'b0;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      total_s7[lane] = '0;
      for (int prog = 0; prog < NUM_INJ; prog++) begin
        offset_lower_edge = $signed(BOUND_W'(offset_s7[prog][lane]));
        offset_upper_edge = $signed(BOUND_W'(offset_s7[prog][lane+1]));
        hit = window_s7[prog].live && (offset_upper_edge >= $signed(window_s7[prog].lower)) &&
            (offset_lower_edge < $signed(window_s7[prog].upper));
        if (hit) begin
          total_s7[lane] = total_s7[lane] + TOTAL_W'(window_s7[prog].amplitude);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_at[7]) begin
      total_s8 <= total_s7;
    end
  end

  // Add the total to the sample, keeping the range above 127 for the share
  always_comb begin
    fill_value_s8 = '0;
    if (!stage_q[LAST_STAGE].is_desc) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        fill_value_s8[lane] = VALUE_W'($signed(stage_q[LAST_STAGE].sample[lane])) +
            VALUE_W'(total_s8[lane]);
      end
    end
  end

  assign fill_valid_s8 = valid_q[LAST_STAGE] && !stage_q[LAST_STAGE].is_desc;
  assign zero_dm_s1 = bank_zero_dm_q[sel_bank_s1];

  // Hold the spectrum until its sum is known
  mfrb_inj_zdm #(
    .TOTAL_W  (TOTAL_W),
    .VALUE_W  (VALUE_W),
    .OUT_DEPTH(OUT_DEPTH)
  ) u_zdm (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .admit_zdm_desc_s0 (take && entry_beat_q.is_desc),
    .admit_zdm_kind_s0 (entry_beat_q.desc.kind),
    .admit_zdm_index_s0(beat_count_q),
    .zdm_admit_desc_ok (zdm_admit_desc_ok),
    .zdm_admit_beat_ok (zdm_admit_beat_ok),
    .zdm_admit_buffer  (zdm_admit_buffer),
    .queue_push_s1     (desc_at[1]),
    .queue_desc_s1     (stage_q[1].desc),
    .queue_zero_dm_s1  (zero_dm_s1),
    .fill_valid_s8     (fill_valid_s8),
    .fill_buffer_s8    (stage_q[LAST_STAGE].buffer),
    .fill_index_s8     (stage_q[LAST_STAGE].index),
    .fill_last_s8      (stage_q[LAST_STAGE].last),
    .fill_value_s8     (fill_value_s8),
    .fill_total_s8     (total_s8),
    .zdm_out_valid     (out_push),
    .zdm_out_beat      (out_beat),
    .out_zdm_level     (out_level),
    .out_zdm_empty     (out_empty),
    .zdm_ctrl_idle     (zdm_ctrl_idle)
  );

  mfrb_fifo #(
    .WIDTH($bits(nrm_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (out_in_ready),
    .in_data  (out_beat),
    .out_valid(inj_dec_valid),
    .out_ready(dec_inj_ready),
    .out_data (inj_dec_beat),
    .level    (out_level),
    .full     (out_full),
    .empty    (out_empty)
  );

  assign inj_ctrl_idle = !entry_valid_q && (valid_q == '0) && zdm_ctrl_idle;

endmodule
