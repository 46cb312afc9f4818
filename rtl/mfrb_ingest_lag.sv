// Ingest lag window per beam

module mfrb_ingest_lag
  import mfrb_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            seq_lag_enable,
    input  logic [    SEQ_W-1:0]            seq_lag_newest,
    input  logic [         10:0]            ctrl_ing_lag_limit,
    input  logic [NUM_BEAMS-1:0]            seq_lag_started,
    input  logic [NUM_BEAMS-1:0][SEQ_W-1:0] seq_lag_exp,
    input  logic [NUM_BEAMS-1:0][GAP_W-1:0] seq_lag_fill,
    output logic [NUM_BEAMS-1:0]            lag_seq_due_s3,
    output logic [NUM_BEAMS-1:0][GAP_W-1:0] lag_seq_amount_s3,
    output logic [NUM_BEAMS-1:0]            lag_seq_lose_s3
);

  // With lag = N - E, a beam is due when lag - LAG_LIMIT lies in 1..GAP_MAX.
  // The newest input is N - 1, so lag - LAG_LIMIT = (N - 1) - (LAG_LIMIT - 1) - E
  // and only one 48-bit subtract per beam is needed after the shared one.

  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(GAP_MAX);
  localparam logic [SEQ_W-1:0] EXCESS_MAX = SEQ_W'(GAP_MAX);

  logic [10:0] limit_less_one;
  logic [NUM_BEAMS-1:0][GAP_W-1:0] fill_room_s2;
  logic [NUM_BEAMS-1:0][GAP_W-1:0] excess_low_s2;
  logic [NUM_BEAMS-1:0] fill_short_s2;

  logic [SEQ_W-1:0] threshold_s1;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] excess_s2;
  logic [NUM_BEAMS-1:0] started_s2;

  // Shift the newest position by the limit
  assign limit_less_one = ctrl_ing_lag_limit - 11'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_s1 <= '0;
    end else if (seq_lag_enable) begin
      threshold_s1 <= seq_lag_newest - SEQ_W'(limit_less_one);
    end
  end

  // Subtract every beam from the threshold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_s2  <= '0;
      started_s2 <= '0;
    end else if (seq_lag_enable) begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        excess_s2[beam] <= threshold_s1 - seq_lag_exp[beam];
      end
      started_s2 <= seq_lag_started;
    end
  end

  // Size each fill
  always_comb begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      fill_room_s2[beam]  = GAP_FULL - seq_lag_fill[beam];
      excess_low_s2[beam] = excess_s2[beam][GAP_W-1:0];
      fill_short_s2[beam] = fill_room_s2[beam] <= excess_low_s2[beam];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_seq_due_s3 <= '0;
      lag_seq_amount_s3 <= '0;
      lag_seq_lose_s3 <= '0;
    end else if (seq_lag_enable) begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        lag_seq_due_s3[beam] <= started_s2[beam] && (seq_lag_fill[beam] < GAP_FULL) &&
                                (excess_s2[beam] != '0) && (excess_s2[beam] <= EXCESS_MAX);
        lag_seq_amount_s3[beam] <= fill_short_s2[beam] ? fill_room_s2[beam] : excess_low_s2[beam];
        lag_seq_lose_s3[beam] <= fill_short_s2[beam];
      end
    end
  end

endmodule
