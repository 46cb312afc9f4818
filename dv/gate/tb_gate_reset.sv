// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset
  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;
;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 200;

  logic                  clk;
  logic                  rst_n;
  logic [ IN_DATA_W-1:0] s_axis_tdata;
  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic                  s_axis_tlast;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic                  m_axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  int                    errors;
  int                    data_unknown;

  mfrb_top u_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // Hold every input but the clock and reset idle
  initial begin
    s_axis_tdata  = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    m_axi_rvalid  = 1'b0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Report a control output that is not 0 or 1
  task automatic check_known(input string name, input logic value, input string phase);
    if ($isunknown(value)) begin
      if (errors < 20) begin
        $display("FAIL: %s is %b %s, at %0t", name, value, phase, $time);
      end
      errors++;
    end
  endtask

  task automatic check_controls(input string phase);
    check_known("s_axis_tready", s_axis_tready, phase);
    check_known("m_axi_awvalid", m_axi_awvalid, phase);
    check_known("m_axi_wvalid", m_axi_wvalid, phase);
    check_known("m_axi_wlast", m_axi_wlast, phase);
    check_known("m_axi_bready", m_axi_bready, phase);
    check_known("m_axi_arvalid", m_axi_arvalid, phase);
    check_known("m_axi_rready", m_axi_rready, phase);
    check_known("m_axis_tvalid", m_axis_tvalid, phase);
    check_known("m_axis_tlast", m_axis_tlast, phase);
    check_known("pready", pready, phase);
    check_known("pslverr", pslverr, phase);
    check_known("irq", irq, phase);
  endtask

  // Start from X, reset, release and watch the outputs
  initial begin
    errors = 0;
    data_unknown = 0;
    rst_n = 1'bx;
    #3 rst_n = 1'b0;
    $display("gate_reset: reset asserted at %0t", $time);
    repeat (ResetCycles) @(negedge clk);
    check_controls("in reset");

    rst_n = 1'b1;
    $display("gate_reset: reset released at %0t", $time);
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      check_controls("after reset");
      if ($isunknown(
              {m_axi_awaddr, m_axi_araddr, m_axi_awlen, m_axi_arlen, m_axis_tdata, prdata}
          )) begin
        data_unknown++;
      end
      @(negedge clk);
    end

    $display("gate_reset: %0d cycles checked, %0d cycles with unknown data outputs", CheckCycles,
             data_unknown);
    if (errors != 0) begin
      $fatal(1, "FAIL gate_reset: %0d unknown control outputs", errors);
    end
    $display("PASS gate_reset");
    $finish;
  end

endmodule
