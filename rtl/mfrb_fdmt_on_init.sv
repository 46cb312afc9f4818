// FDMT iteration 0 running sums

module mfrb_fdmt_on_init
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  logic                                     ctrl_all_clear,
  input  logic                                     seq_ini_start,
  input  logic    [    PASS_W-1:0]                 seq_ini_pass,
  output logic                                     ini_seq_busy,
  output logic                                     ini_inb_re,
  output logic    [ IN_BEAT_W-1:0]                 ini_inb_beat,
  input  logic    [IN_SAMPLES-1:0][AXI_DATA_W-1:0] inb_ini_rdata,
  output buf_wr_t [ BUF_PORTS-1:0]                 ini_buf_wr
);

  // The chain starts in the stage where the input buffer read returns
  localparam int unsigned CHAIN_FIRST = BUF_READ_LATENCY;
  localparam int unsigned CHAIN_LAST = CHAIN_FIRST + INPUT_OVERLAP;
  localparam int unsigned SELECT_STAGE = CHAIN_LAST + 1;
  localparam int unsigned STAGES = SELECT_STAGE + 1;
  localparam logic [SUB_IDX_W-1:0] PAIR_ENTRIES = SUB_IDX_W'(IN_CHANNEL_PAIRS);

  typedef logic signed [INIT_SUM_W-1:0] sum_t;
  typedef sum_t [BLOCK_LEN-1:0] sum_row_t;
  typedef sum_row_t [INPUT_OVERLAP:0] chain_t;
  typedef logic [IN_SAMPLES-1:0][IN_SAMPLE_W-1:0] channel_t;

  // Rows of one channel pair in one cycle
  typedef struct packed {
    logic [PAIR_LANE_W-1:0]     lane;
    logic [1:0][INIT_ROW_W-1:0] row;
    logic [1:0][1:0]            row_valid;
    logic [1:0][POS_W-1:0]      wr_pos;
  } init_cmd_t;

  logic                                                 subq_valid;
  sub_rec_t                                             subq_rec;
  logic                                                 subq_pop;
  logic                                                 subq_done;
  logic      [           SUB_IDX_W-1:0]                 pass_base;

  logic                                                 active_q;
  logic                                                 phase_q;
  logic      [                     1:0][     POS_W-1:0] wr_pos_q;
  logic                                                 issue;
  logic                                                 issue_last;
  init_cmd_t                                            issue_cmd;
  logic      [                     1:0][   COUNT_W-1:0] pair_count;
  logic      [                     1:0][INIT_ROW_W-1:0] pair_first;
  logic      [             COUNT_W-1:0]                 phase_row;
  logic                                                 rec_unused;
  logic                                                 cmd_unused;

  logic      [              STAGES-1:0]                 stage_valid_q;
  init_cmd_t                                            stage_cmd_q   [STAGES];
  channel_t  [CHAIN_LAST-1:CHAIN_FIRST][           1:0] channel_q;
  chain_t    [  CHAIN_LAST:CHAIN_FIRST][           1:0] chain_q;
  row_t      [                     1:0][           1:0] select_q;

  // Walk the channel pairs of the pass
  assign pass_base = SUB_IDX_W'(SUB_BASE[seq_ini_pass][0]);

  mfrb_fdmt_on_subq #(
    .STEP(2)
  ) u_subq (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .seq_subq_start  (seq_ini_start),
    .seq_subq_base   (pass_base),
    .seq_subq_entries(PAIR_ENTRIES),
    .subq_seq_valid  (subq_valid),
    .subq_seq_rec    (subq_rec),
    .seq_subq_pop    (subq_pop),
    .subq_seq_done   (subq_done)
  );

  // Emit up to two rows of each channel per cycle
  assign pair_count = {subq_rec.count_odd, subq_rec.count};
  assign pair_first = {subq_rec.first_odd, subq_rec.first};
  assign phase_row = {{(COUNT_W - 2) {1'b0}}, phase_q, 1'b0};
  assign issue = active_q && subq_valid;
  assign issue_last = phase_q || ((subq_rec.count <= COUNT_W'(2)) &&
                                  (subq_rec.count_odd <= COUNT_W'(2)));
  assign subq_pop = issue && issue_last;
  assign rec_unused = ^{subq_rec.split_start, subq_rec.split_second, subq_rec.split_third,
                       subq_rec.ratio, subq_rec.ratio_twice};

  always_comb begin
    issue_cmd.lane = subq_rec.ordinal[PAIR_LANE_W-1:0];
    for (int ch = 0; ch < 2; ch++) begin
      issue_cmd.row[ch] = pair_first[ch] + INIT_ROW_W'({phase_q, 1'b0});
      issue_cmd.row_valid[ch][0] = phase_row < pair_count[ch];
      issue_cmd.row_valid[ch][1] = (phase_row + 1'b1) < pair_count[ch];
      issue_cmd.wr_pos[ch] = wr_pos_q[ch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      phase_q  <= 1'b0;
      wr_pos_q <= '0;
    end else if (ctrl_all_clear) begin
      active_q <= 1'b0;
      phase_q  <= 1'b0;
      wr_pos_q <= '0;
    end else if (seq_ini_start) begin
      active_q <= 1'b1;
      phase_q  <= 1'b0;
      wr_pos_q <= '0;
    end else begin
      if (active_q && subq_done) begin
        active_q <= 1'b0;
      end
      if (issue) begin
        phase_q <= !issue_last;
        for (int ch = 0; ch < 2; ch++) begin
          wr_pos_q[ch] <= wr_pos_q[ch] + POS_W'(issue_cmd.row_valid[ch][0]) +
              POS_W'(issue_cmd.row_valid[ch][1]);
        end
      end
    end
  end

  // Read all samples of the pair's 64 channels
  assign ini_inb_re   = issue;
  assign ini_inb_beat = IN_BEAT_W'(subq_rec.ordinal >> PAIR_LANE_W);

  // Advance the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    stage_cmd_q[0] <= issue_cmd;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_cmd_q[stage] <= stage_cmd_q[stage-1];
    end
  end

  // Pick the pair's two channels and start each chain with the newest sample
  always_ff @(posedge clk) begin
    if (stage_valid_q[CHAIN_FIRST-1]) begin
      for (int ch = 0; ch < 2; ch++) begin
        for (int sample = 0; sample < IN_SAMPLES; sample ++) begin
          channel_q[CHAIN_FIRST][ch][sample] <= inb_ini_rdata[sample][
              stage_cmd_q[CHAIN_FIRST-1].lane*PAIR_W+ch*IN_SAMPLE_W+:IN_SAMPLE_W];
        end
        chain_q[CHAIN_FIRST][ch] <= '0;
        for (int t = 0; t < BLOCK_LEN; t++) begin
          chain_q[CHAIN_FIRST][ch][0][t] <= sum_t'(signed'(inb_ini_rdata[t+INPUT_OVERLAP][
              stage_cmd_q[CHAIN_FIRST-1].lane*PAIR_W+ch*IN_SAMPLE_W+:IN_SAMPLE_W]));
        end
      end
    end
  end

  // Add one older sample per stage
  for (genvar stage = CHAIN_FIRST + 1; stage <= CHAIN_LAST; stage++) begin : g_chain
    localparam int unsigned M = stage - CHAIN_FIRST;

    if (stage < CHAIN_LAST) begin : g_channel
      always_ff @(posedge clk) begin
        if (stage_valid_q[stage-1]) begin
          channel_q[stage] <= channel_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        for (int ch = 0; ch < 2; ch++) begin
          chain_q[stage][ch] <= chain_q[stage-1][ch];
          for (int t = 0; t < BLOCK_LEN; t++) begin
            chain_q[stage][ch][M][t] <= chain_q[stage-1][ch][M-1][t] +
                sum_t'(signed'(channel_q[stage-1][ch][t+INPUT_OVERLAP-M]));
          end
        end
      end
    end
  end

  // Select the rows to store
  always_ff @(posedge clk) begin
    if (stage_valid_q[CHAIN_LAST]) begin
      for (int ch = 0; ch < 2; ch++) begin
        for (int k = 0; k < 2; k++) begin
          for (int t = 0; t < BLOCK_LEN; t++) begin
            select_q[ch][k][t] <= BUF_W'(signed'(chain_q[CHAIN_LAST][ch][
                stage_cmd_q[CHAIN_LAST].row[ch] + INIT_ROW_W'(k)][t]));
          end
        end
      end
    end
  end

  // Write even channels to parity 0 and odd channels to parity 1
  always_comb begin
    logic [POS_W-1:0] pos;

    ini_buf_wr = '0;
    for (int ch = 0; ch < 2; ch++) begin
      for (int k = 0; k < 2; k++) begin
        pos = stage_cmd_q[SELECT_STAGE].wr_pos[ch] + POS_W'(k);
        if (stage_valid_q[SELECT_STAGE] && stage_cmd_q[SELECT_STAGE].row_valid[ch][k]) begin
          ini_buf_wr[buf_port(ch, 32'(pos[0]))].we   = 1'b1;
          ini_buf_wr[buf_port(ch, 32'(pos[0]))].addr = BUF_ADDR_W'(pos >> 1);
          ini_buf_wr[buf_port(ch, 32'(pos[0]))].data = select_q[ch][k];
        end
      end
    end
  end

  assign cmd_unused   = ^{stage_cmd_q[SELECT_STAGE].lane, stage_cmd_q[SELECT_STAGE].row};
  assign ini_seq_busy = active_q || (stage_valid_q != '0);

endmodule
