// AXI4 memory manager

module mfrb_mm
  import mfrb_pkg::*;
  import mfrb_reg_pkg::MM_WEIGHT_RESET;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic        [MM_CLIENTS-1:0]                  cli_mm_rd_valid,
  input  mm_rd_req_t  [MM_CLIENTS-1:0]                  cli_mm_rd_req,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_rd_ready,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_rd_valid,
  output mm_rd_data_t [MM_CLIENTS-1:0]                  mm_cli_rd_data,
  input  logic        [MM_CLIENTS-1:0]                  cli_mm_wr_valid,
  input  mm_wr_beat_t [MM_CLIENTS-1:0]                  cli_mm_wr_beat,
  input  logic                                          rw_mm_wr_fill,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_ready,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done_err,
  input  logic        [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] ctrl_mm_weight,
  input  logic                                          ctrl_all_halt,
  output mm_status_t                                    mm_ctrl_status,
  output logic                                          mm_ctrl_rd_err,
  output logic                                          mm_ctrl_wr_err,
  output logic        [  AXI_ID_W-1:0]                  m_axi_awid,
  output logic        [AXI_ADDR_W-1:0]                  m_axi_awaddr,
  output logic        [ AXI_LEN_W-1:0]                  m_axi_awlen,
  output logic        [           2:0]                  m_axi_awsize,
  output logic        [           1:0]                  m_axi_awburst,
  output logic                                          m_axi_awvalid,
  input  logic                                          m_axi_awready,
  output logic        [AXI_DATA_W-1:0]                  m_axi_wdata,
  output logic        [AXI_STRB_W-1:0]                  m_axi_wstrb,
  output logic                                          m_axi_wlast,
  output logic                                          m_axi_wvalid,
  input  logic                                          m_axi_wready,
  input  logic        [  AXI_ID_W-1:0]                  m_axi_bid,
  input  logic        [           1:0]                  m_axi_bresp,
  input  logic                                          m_axi_bvalid,
  output logic                                          m_axi_bready,
  output logic        [  AXI_ID_W-1:0]                  m_axi_arid,
  output logic        [AXI_ADDR_W-1:0]                  m_axi_araddr,
  output logic        [ AXI_LEN_W-1:0]                  m_axi_arlen,
  output logic        [           2:0]                  m_axi_arsize,
  output logic        [           1:0]                  m_axi_arburst,
  output logic                                          m_axi_arvalid,
  input  logic                                          m_axi_arready,
  input  logic        [  AXI_ID_W-1:0]                  m_axi_rid,
  input  logic        [AXI_DATA_W-1:0]                  m_axi_rdata,
  input  logic        [           1:0]                  m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  output logic                                          m_axi_rready
);

  localparam int unsigned BURST_W = $clog2(MEM_MAX_BURST);
  localparam int unsigned WR_DATA_DEPTH = 64;
  localparam int unsigned WR_BACKLOG_MAX = 32;
  localparam int unsigned WR_IDLE_CLOSE = 8;
  localparam int unsigned WR_TRACK_DEPTH = 32;
  localparam int unsigned CREDIT_PERIOD = 128;
  localparam int unsigned CREDIT_STEP = 7;
  localparam int unsigned CREDIT_MAX = 64;
  localparam int unsigned RD_COUNT_W = $clog2(MEM_MAX_READS + 1);
  localparam int unsigned WR_COUNT_W = $clog2(MM_CLIENTS * WR_TRACK_DEPTH + 1);
  localparam logic [2:0] AXI_SIZE = 3'(MEM_BEAT_SHIFT);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  logic [RD_COUNT_W-1:0]                  reads_outstanding;
  logic [WR_COUNT_W-1:0]                  writes_outstanding;
  logic                                   rd_busy;
  logic                                   wr_busy;
  logic                                   accept;
  logic                                   busy;

  logic                                   idle_q;

  logic [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] weight_q;
  logic                                   halt_q;

  // Register the configuration inputs. The combiners see a halt one cycle
  // late, which only delays the closing of an open burst, and idle stays low
  // while a burst is open, so a search reset still waits for that burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= MM_WEIGHT_RESET;
    end else if (weight_q != ctrl_mm_weight) begin
      weight_q <= ctrl_mm_weight;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q <= 1'b0;
    end else if (halt_q != ctrl_all_halt) begin
      halt_q <= ctrl_all_halt;
    end
  end

  // Read path
  mfrb_mm_rd #(
    .BURST_W      (BURST_W),
    .CREDIT_PERIOD(CREDIT_PERIOD),
    .CREDIT_STEP  (CREDIT_STEP),
    .CREDIT_MAX   (CREDIT_MAX)
  ) u_rd (
    .clk              (clk),
    .rst_n            (rst_n),
    .weight           (weight_q),
    .cli_mm_rd_valid  (cli_mm_rd_valid),
    .cli_mm_rd_req    (cli_mm_rd_req),
    .mm_cli_rd_ready  (mm_cli_rd_ready),
    .mm_cli_rd_valid  (mm_cli_rd_valid),
    .mm_cli_rd_data   (mm_cli_rd_data),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rdata      (m_axi_rdata),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .reads_outstanding(reads_outstanding),
    .rd_err           (mm_ctrl_rd_err),
    .busy             (rd_busy)
  );

  // Write path
  mfrb_mm_wr #(
    .BURST_W      (BURST_W),
    .DATA_DEPTH   (WR_DATA_DEPTH),
    .BACKLOG_MAX  (WR_BACKLOG_MAX),
    .IDLE_CLOSE   (WR_IDLE_CLOSE),
    .TRACK_DEPTH  (WR_TRACK_DEPTH),
    .CREDIT_PERIOD(CREDIT_PERIOD),
    .CREDIT_STEP  (CREDIT_STEP),
    .CREDIT_MAX   (CREDIT_MAX)
  ) u_wr (
    .clk               (clk),
    .rst_n             (rst_n),
    .halt              (halt_q),
    .weight            (weight_q),
    .cli_mm_wr_valid   (cli_mm_wr_valid),
    .cli_mm_wr_beat    (cli_mm_wr_beat),
    .rw_mm_wr_fill     (rw_mm_wr_fill),
    .mm_cli_wr_ready   (mm_cli_wr_ready),
    .mm_cli_wr_done    (mm_cli_wr_done),
    .mm_cli_wr_done_err(mm_cli_wr_done_err),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .writes_outstanding(writes_outstanding),
    .wr_err            (mm_ctrl_wr_err),
    .busy              (wr_busy)
  );

  // Fixed burst fields
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;

  // Report idle once nothing is queued or in flight. A request taken in this
  // cycle counts too, because the queues show it only in the next one.
  assign accept = (|(cli_mm_rd_valid & mm_cli_rd_ready)) || (|(cli_mm_wr_valid & mm_cli_wr_ready));
  assign busy = rd_busy || wr_busy || accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else if (idle_q == busy) begin
      idle_q <= !busy;
    end
  end

  assign mm_ctrl_status.reads_outstanding = $bits(
      mm_ctrl_status.reads_outstanding
  )'(reads_outstanding);
  assign mm_ctrl_status.writes_outstanding = $bits(
      mm_ctrl_status.writes_outstanding
  )'(writes_outstanding);
  assign mm_ctrl_status.idle = idle_q;

endmodule
