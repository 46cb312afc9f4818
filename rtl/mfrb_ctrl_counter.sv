// Saturating event counter

module mfrb_ctrl_counter #(
  parameter int unsigned COUNT_W = 32,
  parameter int unsigned INC_W   = 11
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               cnt_clear,
  input  logic [  INC_W-1:0] cnt_increment,
  output logic [COUNT_W-1:0] cnt_value
);

  logic [COUNT_W:0] sum;
  logic [COUNT_W-1:0] saturated;
  logic update;

  // Add beside the clear, so the address decode of a clear does not feed the
  // adder, and count an event of the clearing cycle from zero
  assign sum = {1'b0, cnt_value} + (COUNT_W + 1)'(cnt_increment);
  assign saturated = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  assign update = cnt_clear || (cnt_increment != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value <= '0;
    end else if (update) begin
      cnt_value <= cnt_clear ? COUNT_W'(cnt_increment) : saturated;
    end
  end

endmodule
