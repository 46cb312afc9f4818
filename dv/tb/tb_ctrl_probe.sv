// Control register probe

module tb_ctrl_probe
  import mfrb_reg_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  psel,
  input logic                  penable,
  input logic                  pwrite,
  input logic [REG_ADDR_W-1:0] paddr,
  input logic [          31:0] pwdata,
  input logic [           3:0] pstrb,
  input logic                  ctrl_all_clear
);

  import "DPI-C" function void tb_ctrl_search_reset(input int busy);

  logic reset_write;
  logic sr_busy_q;
  logic busy_q;

  // Follow CONTROL.SEARCH_RESET from the unit's ports, so that the probe
  // also holds on a netlist of the control unit
  assign reset_write = psel && penable && pwrite && pstrb[0] && pwdata[1] &&
                       ({paddr[REG_ADDR_W-1:2], 2'b00} == REG_CONTROL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_busy_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      sr_busy_q <= 1'b0;
    end else if (reset_write) begin
      sr_busy_q <= 1'b1;
    end
  end

  // Report every change of CONTROL.SEARCH_RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      if (sr_busy_q != busy_q) begin
        tb_ctrl_search_reset(int'(sr_busy_q));
      end
      busy_q <= sr_busy_q;
    end
  end

endmodule
