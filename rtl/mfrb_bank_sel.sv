// Configuration bank selection

module mfrb_bank_sel
  import mfrb_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       sel_enable_s0,
  input  logic       [    SEQ_W-1:0] sel_seq_s0,
  input  bank_info_t [NUM_BANKS-1:0] ctrl_bank_info,
  output logic       [   BANK_W-1:0] sel_bank_s1
);

  logic [NUM_BANKS-1:0] bank_started_s0;
  logic [BANK_W-1:0] best_bank_s0;
  logic [BANK_W-1:0] oldest_bank_s0;
  logic any_started_s0;

  // Compare the sample with every effective sequence number
  // A set loaded by a reset counts as started for every sample. It holds rank
  // 0, so every started committed set still wins over it.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_started_s0[bank] = ctrl_bank_info[bank].valid &&
          (ctrl_bank_info[bank].reset_loaded || !seq_before(sel_seq_s0, ctrl_bank_info[bank].eff));
    end
  end

  // Pick the newest started bank, else the oldest valid one. Every pair of
  // banks is compared at once instead of walking the banks in a chain, and
  // equal ranks go to the lower index.
  always_comb begin
    logic [NUM_BANKS-1:0] best;
    any_started_s0 = 1'b0;
    best_bank_s0   = '0;
    oldest_bank_s0 = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      best[bank] = bank_started_s0[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        if ((other != bank) && bank_started_s0[other] &&
            ((ctrl_bank_info[other].rank > ctrl_bank_info[bank].rank) ||
             ((ctrl_bank_info[other].rank == ctrl_bank_info[bank].rank) && (other < bank)))) begin
          best[bank] = 1'b0;
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (best[bank]) begin
        any_started_s0 = 1'b1;
        best_bank_s0   = BANK_W'(bank);
      end
      if (ctrl_bank_info[bank].valid && ctrl_bank_info[bank].rank == '0) begin
        oldest_bank_s0 = BANK_W'(bank);
      end
    end
  end

  // Register the choice when the caller's stage advances
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_bank_s1 <= '0;
    end else if (sel_enable_s0) begin
      sel_bank_s1 <= any_started_s0 ? best_bank_s0 : oldest_bank_s0;
    end
  end

endmodule
