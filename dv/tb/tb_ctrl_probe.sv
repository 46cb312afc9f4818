// Control register probe

module tb_ctrl_probe (
  input logic clk,
  input logic rst_n,
  input logic sr_busy
);

  import "DPI-C" function void tb_ctrl_search_reset(input int busy);

  logic busy_q;

  // Report every change of CONTROL.SEARCH_RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      if (sr_busy != busy_q) begin
        tb_ctrl_search_reset(int'(sr_busy));
      end
      busy_q <= sr_busy;
    end
  end

endmodule
