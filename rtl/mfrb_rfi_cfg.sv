// RFI configuration banks

module mfrb_rfi_cfg
  import mfrb_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  cfg_commit_t                             ctrl_all_commit,
  input  logic                                    mask_read_s0,
  input  logic        [   BANK_W-1:0]             mask_bank_s0,
  input  logic        [FE_BEAT_W-1:0]             mask_beat_s0,
  output logic        [ FE_LANES-1:0]             cfg_mask_s1,
  output logic        [NUM_BANKS-1:0][       7:0] cfg_clip_k,
  output logic        [NUM_BANKS-1:0][       3:0] cfg_mean_shift,
  output logic        [NUM_BANKS-1:0][       3:0] cfg_scale_shift,
  output logic        [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_min,
  output logic        [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_max,
  output logic        [NUM_BANKS-1:0]             cfg_clip_en,
  output logic        [NUM_BANKS-1:0]             cfg_automask_en,
  output logic        [NUM_BANKS-1:0]             cfg_zdm_en
);

  logic [NUM_BANKS-1:0][FE_BEATS-1:0][FE_LANES-1:0] mask_q;

  // Store the fields of a committed set
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic load;

    assign load = ctrl_all_commit.valid && (ctrl_all_commit.bank == BANK_W'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask_q[bank] <= '0;
        cfg_clip_k[bank] <= '0;
        cfg_mean_shift[bank] <= '0;
        cfg_scale_shift[bank] <= '0;
        cfg_scale_min[bank] <= '0;
        cfg_scale_max[bank] <= '0;
        cfg_clip_en[bank] <= 1'b0;
        cfg_automask_en[bank] <= 1'b0;
        cfg_zdm_en[bank] <= 1'b0;
      end else if (load) begin
        mask_q[bank] <= ctrl_all_commit.set.rfi_mask;
        cfg_clip_k[bank] <= ctrl_all_commit.set.rfi_clip_k;
        cfg_mean_shift[bank] <= ctrl_all_commit.set.rfi_mean_shift;
        cfg_scale_shift[bank] <= ctrl_all_commit.set.rfi_scale_shift;
        cfg_scale_min[bank] <= ctrl_all_commit.set.rfi_scale_min;
        cfg_scale_max[bank] <= ctrl_all_commit.set.rfi_scale_max;
        cfg_clip_en[bank] <= ctrl_all_commit.set.rfi_clip_en;
        cfg_automask_en[bank] <= ctrl_all_commit.set.rfi_automask_en;
        cfg_zdm_en[bank] <= ctrl_all_commit.set.rfi_zdm_en;
      end
    end
  end

  // Read the static mask of one beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mask_s1 <= '0;
    end else if (mask_read_s0) begin
      cfg_mask_s1 <= mask_q[mask_bank_s0][mask_beat_s0];
    end
  end

endmodule
