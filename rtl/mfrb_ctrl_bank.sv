// Configuration banks and commits

module mfrb_ctrl_bank
  import mfrb_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_bank_clear,
  input  cfg_set_t                    ctrl_bank_shadow,
  input  logic                        ctrl_bank_commit_req,
  input  logic        [    SEQ_W-1:0] ctrl_bank_commit_seq,
  input  logic                        ing_ctrl_commit_ack,
  input  logic        [    SEQ_W-1:0] ing_ctrl_newest_seq,
  input  logic                        ing_ctrl_newest_valid,
  input  logic                        ctrl_bank_oldest_valid,
  input  logic        [    SEQ_W-1:0] ctrl_bank_oldest_seq,
  output logic                        ctrl_ing_commit_hold,
  output cfg_commit_t                 ctrl_all_commit,
  output bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  output logic                        ctrl_bank_pending,
  output logic                        ctrl_bank_refused,
  output logic        [          1:0] ctrl_bank_reason,
  output logic        [   BANK_W-1:0] ctrl_bank_last,
  output logic                        ctrl_bank_refused_pulse
);

  typedef enum logic [2:0] {
    BANK_INIT,
    BANK_IDLE,
    BANK_HOLD,
    BANK_COMPARE,
    BANK_DECIDE
  } bank_state_e;

  localparam logic [1:0] REASON_NOT_BEYOND_INGEST = 2'd1;
  localparam logic [1:0] REASON_NOT_BEYOND_SET = 2'd2;
  localparam logic [1:0] REASON_NO_FREE_BANK = 2'd3;
  localparam logic [1:0] SETTLE_DONE = 2'd2;

  bank_state_e state_q;
  bank_state_e state_d;

  bank_info_t [NUM_BANKS-1:0] info_q;
  logic [SEQ_W-1:0] commit_seq_q;
  logic [SEQ_W-1:0] ingest_seq_q;
  logic ingest_valid_q;
  logic [SEQ_W-1:0] newest_eff_q;
  logic newest_numbered_q;
  logic beyond_ingest_q;
  logic beyond_set_q;
  logic have_free_q;
  logic [BANK_W-1:0] free_bank_q;
  logic [BANK_W-1:0] valid_count_q;

  logic have_free;
  logic [BANK_W-1:0] free_bank;
  logic [BANK_W-1:0] valid_count;
  logic [SEQ_W-1:0] newest_eff;
  logic newest_numbered;
  logic [SEQ_W-1:0] second_eff;
  logic second_valid;
  logic [BANK_W-1:0] oldest_bank;
  logic retire;
  logic accept;
  logic table_change;
  logic [SEQ_W-1:0] second_eff_q;
  logic second_valid_q;
  logic passed_q;
  logic [1:0] settle_q;

  // Summarize the bank table
  always_comb begin
    have_free = 1'b0;
    free_bank = '0;
    valid_count = '0;
    newest_eff = '0;
    newest_numbered = 1'b0;
    second_eff = '0;
    second_valid = 1'b0;
    oldest_bank = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (!info_q[bank].valid) begin
        have_free = 1'b1;
        free_bank = BANK_W'(bank);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (info_q[bank].valid) begin
        valid_count = valid_count + BANK_W'(1);
        if (info_q[bank].rank == '0) begin
          oldest_bank = BANK_W'(bank);
        end
        if (info_q[bank].rank == BANK_W'(1)) begin
          second_eff   = info_q[bank].eff;
          second_valid = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (info_q[bank].valid && info_q[bank].rank == valid_count - BANK_W'(1)) begin
        newest_eff = info_q[bank].eff;
        newest_numbered = !info_q[bank].reset_loaded;
      end
    end
  end

  // Retire the oldest set once everything has passed the next one. The 48-bit
  // compare works on a registered copy of the next set, so a retirement waits
  // until two cycles after the last change of the table, when the copy and the
  // compare have both caught up. A later retirement is always safe.
  assign accept = beyond_ingest_q && beyond_set_q && have_free_q;
  assign table_change = (state_q == BANK_INIT) || ((state_q == BANK_DECIDE) && accept) || retire;
  assign retire = (state_q == BANK_IDLE) && !ctrl_bank_commit_req && (settle_q == SETTLE_DONE) &&
                  passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_eff_q <= '0;
      second_valid_q <= 1'b0;
      passed_q <= 1'b0;
    end else begin
      second_eff_q <= second_eff;
      second_valid_q <= second_valid;
      passed_q <= second_valid_q && ctrl_bank_oldest_valid && !seq_before(
          ctrl_bank_oldest_seq, second_eff_q
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (table_change || (settle_q != SETTLE_DONE)) begin
      settle_q <= table_change ? '0 : settle_q + 2'd1;
    end
  end

  // Step the commit sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BANK_INIT: state_d = BANK_IDLE;
      BANK_IDLE: begin
        if (ctrl_bank_commit_req) begin
          state_d = BANK_HOLD;
        end
      end
      BANK_HOLD: begin
        if (ing_ctrl_commit_ack) begin
          state_d = BANK_COMPARE;
        end
      end
      BANK_COMPARE: state_d = BANK_DECIDE;
      BANK_DECIDE: state_d = BANK_IDLE;
      default: state_d = BANK_IDLE;
    endcase
    if (ctrl_bank_clear) begin
      state_d = BANK_INIT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BANK_INIT;
    end else begin
      state_q <= state_d;
    end
  end

  // Capture the requested sequence number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seq_q <= '0;
    end else if (state_q == BANK_IDLE && ctrl_bank_commit_req) begin
      commit_seq_q <= ctrl_bank_commit_seq;
    end
  end

  // Capture the newest ingested sample and the newest set while ingest is held.
  // Neither moves from the acknowledge to the decision, and the 48-bit
  // compares then start from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_seq_q <= '0;
      ingest_valid_q <= 1'b0;
      newest_eff_q <= '0;
      newest_numbered_q <= 1'b0;
    end else if (state_q == BANK_HOLD) begin
      ingest_seq_q <= ing_ctrl_newest_seq;
      ingest_valid_q <= ing_ctrl_newest_valid;
      newest_eff_q <= newest_eff;
      newest_numbered_q <= newest_numbered;
    end
  end

  // Compare with ingest and the newest set
  // A set loaded by a reset bounds no commit. Its effective sequence number
  // reads 0 but is not one, and a bound of 0 would refuse every commit before
  // the wrap while the beams are numbered from 2^47 up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beyond_ingest_q <= 1'b0;
      beyond_set_q <= 1'b0;
      have_free_q <= 1'b0;
      free_bank_q <= '0;
      valid_count_q <= '0;
    end else if (state_q == BANK_COMPARE) begin
      beyond_ingest_q <= !ingest_valid_q || seq_before(ingest_seq_q, commit_seq_q);
      beyond_set_q <= !newest_numbered_q || seq_before(newest_eff_q, commit_seq_q);
      have_free_q <= have_free;
      free_bank_q <= free_bank;
      valid_count_q <= valid_count;
    end
  end

  // Update the bank table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (state_q == BANK_INIT) begin
      info_q <= '0;
      info_q[0].valid <= 1'b1;
      info_q[0].reset_loaded <= 1'b1;
    end else if (state_q == BANK_DECIDE && accept) begin
      info_q[free_bank_q].valid <= 1'b1;
      info_q[free_bank_q].reset_loaded <= 1'b0;
      info_q[free_bank_q].rank <= valid_count_q;
      info_q[free_bank_q].eff <= commit_seq_q;
    end else if (retire) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (BANK_W'(bank) == oldest_bank) begin
          info_q[bank].valid <= 1'b0;
          info_q[bank].reset_loaded <= 1'b0;
          info_q[bank].rank <= '0;
        end else if (info_q[bank].valid) begin
          info_q[bank].rank <= info_q[bank].rank - BANK_W'(1);
        end
      end
    end
  end

  assign ctrl_all_bank_info = info_q;

  // Broadcast the set to every unit
  logic commit_valid_q;
  logic [BANK_W-1:0] commit_bank_q;
  cfg_set_t commit_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
      commit_bank_q  <= '0;
    end else begin
      commit_valid_q <= (state_q == BANK_INIT) || (state_q == BANK_DECIDE && accept);
      commit_bank_q  <= (state_q == BANK_INIT) ? '0 : free_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BANK_INIT || state_q == BANK_DECIDE) begin
      commit_set_q <= ctrl_bank_shadow;
    end
  end

  assign ctrl_all_commit.valid = commit_valid_q;
  assign ctrl_all_commit.bank = commit_bank_q;
  assign ctrl_all_commit.set = commit_set_q;

  // Hold ingest until the broadcast has left
  assign ctrl_ing_commit_hold = (state_q == BANK_HOLD) || (state_q == BANK_COMPARE) ||
                                (state_q == BANK_DECIDE);

  // Report the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_bank_refused <= 1'b0;
      ctrl_bank_reason <= '0;
      ctrl_bank_last <= '0;
      ctrl_bank_refused_pulse <= 1'b0;
    end else begin
      ctrl_bank_refused_pulse <= (state_q == BANK_DECIDE) && !accept;
      if (state_q == BANK_INIT) begin
        ctrl_bank_refused <= 1'b0;
        ctrl_bank_reason <= '0;
        ctrl_bank_last <= '0;
      end else if (state_q == BANK_DECIDE) begin
        ctrl_bank_refused <= !accept;
        if (accept) begin
          ctrl_bank_reason <= '0;
          ctrl_bank_last   <= free_bank_q;
        end else if (!beyond_ingest_q) begin
          ctrl_bank_reason <= REASON_NOT_BEYOND_INGEST;
        end else if (!beyond_set_q) begin
          ctrl_bank_reason <= REASON_NOT_BEYOND_SET;
        end else begin
          ctrl_bank_reason <= REASON_NO_FREE_BANK;
        end
      end
    end
  end

  assign ctrl_bank_pending = (state_q != BANK_IDLE);

endmodule
