// AXI read address probe

module tb_axi_read_probe
  import mfrb_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  m_axi_arvalid,
  input logic                  m_axi_arready,
  input logic [AXI_ADDR_W-1:0] m_axi_araddr,
  input logic [AXI_LEN_W-1:0]  m_axi_arlen
);

  import "DPI-C" function void tb_axi_read(
    input longint addr,
    input int     beats
  );

  always_ff @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      tb_axi_read(longint'(m_axi_araddr), int'(m_axi_arlen) + 1);
    end
  end

endmodule
