// Memory manager client probe

module tb_mm_probe
  import mfrb_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic [MM_CLIENTS-1:0] cli_mm_rd_valid,
  input logic [MM_CLIENTS-1:0] cli_mm_wr_valid,
  input logic [MM_CLIENTS-1:0] mm_cli_rd_valid
);

  import "DPI-C" function void tb_mm_cycle(
    input int read_requests,
    input int write_beats,
    input int read_returns
  );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tb_mm_cycle(int'(cli_mm_rd_valid), int'(cli_mm_wr_valid), int'(mm_cli_rd_valid));
    end
  end

endmodule
