// Saturating event counter

module mfrb_ctrl_counter #(
  parameter int unsigned COUNT_W = 32,
  parameter int unsigned INC_W = 11
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               cnt_clear,
  input  logic [INC_W-1:0]   cnt_increment,
  output logic [COUNT_W-1:0] cnt_value
);

  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  logic [COUNT_W-1:0] base;
  logic [COUNT_W:0] sum;
  logic update;

  // Count after a clear in the same cycle
  assign base = cnt_clear ? '0 : cnt_value;
  assign sum = {1'b0, base} + (COUNT_W + 1)'(cnt_increment);
  assign update = cnt_clear || (cnt_increment != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value <= '0;
    end else if (update) begin
      cnt_value <= (sum > COUNT_MAX) ? COUNT_MAX[COUNT_W-1:0] : sum[COUNT_W-1:0];
    end
  end

endmodule
