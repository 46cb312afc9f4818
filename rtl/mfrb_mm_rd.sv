// Memory manager read path

module mfrb_mm_rd
  import mfrb_pkg::*;
#(
  parameter  int unsigned BURST_W       = 4,
  parameter  int unsigned CREDIT_PERIOD = 128,
  parameter  int unsigned CREDIT_STEP   = 7,
  parameter  int unsigned CREDIT_MAX    = 64,
  localparam int unsigned COUNT_W       = $clog2(MEM_MAX_READS + 1)
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic        [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] weight,
  input  logic        [MM_CLIENTS-1:0]                  cli_mm_rd_valid,
  input  mm_rd_req_t  [MM_CLIENTS-1:0]                  cli_mm_rd_req,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_rd_ready,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_rd_valid,
  output mm_rd_data_t [MM_CLIENTS-1:0]                  mm_cli_rd_data,
  output logic        [  AXI_ID_W-1:0]                  m_axi_arid,
  output logic        [AXI_ADDR_W-1:0]                  m_axi_araddr,
  output logic        [ AXI_LEN_W-1:0]                  m_axi_arlen,
  output logic                                          m_axi_arvalid,
  input  logic                                          m_axi_arready,
  input  logic        [  AXI_ID_W-1:0]                  m_axi_rid,
  input  logic        [AXI_DATA_W-1:0]                  m_axi_rdata,
  input  logic        [           1:0]                  m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  output logic                                          m_axi_rready,
  output logic        [   COUNT_W-1:0]                  reads_outstanding,
  output logic                                          rd_err,
  output logic                                          busy
);

  localparam int unsigned ID_W = $clog2(MEM_MAX_READS);
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AR_LEVEL_W = $clog2(AR_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]    len;
  } ar_entry_t;

  logic      [   MM_CLIENTS-1:0]                 burst_valid;
  logic      [   MM_CLIENTS-1:0][MEM_ADDR_W-1:0] burst_addr;
  logic      [   MM_CLIENTS-1:0][   BURST_W-1:0] burst_len;
  logic      [   MM_CLIENTS-1:0]                 burst_last;
  logic      [   MM_CLIENTS-1:0]                 split_busy;
  logic      [   MM_CLIENTS-1:0]                 order_ready;
  logic      [   MM_CLIENTS-1:0]                 request;
  logic                                          arb_enable;
  logic                                          grant_valid;
  logic      [   MM_CLIENTS-1:0]                 grant;
  logic      [  MM_CLIENT_W-1:0]                 grant_client;
  logic                                          alloc_valid;
  logic      [         ID_W-1:0]                 alloc_id;
  logic                                          ar_in_ready;
  ar_entry_t                                     ar_in;
  ar_entry_t                                     ar_out;
  logic      [   AR_LEVEL_W-1:0]                 ar_level;
  logic                                          ar_full;
  logic                                          ar_empty;
  logic      [         ID_W-1:0]                 resp_id;
  logic                                          resp_known;
  logic                                          free_valid;
  logic      [         ID_W-1:0]                 free_id;
  logic      [MEM_MAX_READS-1:0]                 in_use;
  logic                                          rob_busy;

  // Split each client's requests into bursts
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_split
    mfrb_mm_rd_split #(
      .BURST_W(BURST_W)
    ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (cli_mm_rd_valid[c]),
      .req        (cli_mm_rd_req[c]),
      .req_ready  (mm_cli_rd_ready[c]),
      .burst_valid(burst_valid[c]),
      .burst_addr (burst_addr[c]),
      .burst_len  (burst_len[c]),
      .burst_last (burst_last[c]),
      .burst_take (grant[c]),
      .busy       (split_busy[c])
    );
  end

  // Pick one burst a cycle when an ID and a queue slot are free
  assign request = burst_valid & order_ready;
  assign arb_enable = alloc_valid && ar_in_ready;

  mfrb_mm_arb #(
    .BURST_W      (BURST_W),
    .CREDIT_PERIOD(CREDIT_PERIOD),
    .CREDIT_STEP  (CREDIT_STEP),
    .CREDIT_MAX   (CREDIT_MAX)
  ) u_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .request_len (burst_len),
    .ring_fill   (1'b0),
    .weight      (weight),
    .enable      (arb_enable),
    .grant_valid (grant_valid),
    .grant       (grant),
    .grant_client(grant_client)
  );

  // Give the burst its ID
  mfrb_mm_rd_tracker #(
    .NUM_IDS(MEM_MAX_READS)
  ) u_tracker (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_id   (alloc_id),
    .alloc_take (grant_valid),
    .free_valid (free_valid),
    .free_id    (free_id),
    .resp_id    (resp_id),
    .resp_known (resp_known),
    .in_use     (in_use),
    .count      (reads_outstanding)
  );

  // Queue the read address
  assign ar_in.id   = AXI_ID_W'(alloc_id);
  assign ar_in.addr = burst_addr[grant_client];
  assign ar_in.len  = burst_len[grant_client];

  mfrb_fifo #(
    .WIDTH($bits(ar_entry_t)),
    .DEPTH(AR_DEPTH)
  ) u_ar_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (grant_valid),
    .in_ready (ar_in_ready),
    .in_data  (ar_in),
    .out_valid(m_axi_arvalid),
    .out_ready(m_axi_arready),
    .out_data (ar_out),
    .level    (ar_level),
    .full     (ar_full),
    .empty    (ar_empty)
  );

  assign m_axi_arid   = ar_out.id;
  assign m_axi_araddr = {ar_out.addr, MEM_BEAT_SHIFT'(0)};
  assign m_axi_arlen  = AXI_LEN_W'(ar_out.len);

  // Reorder the data
  mfrb_mm_rob #(
    .NUM_IDS(MEM_MAX_READS),
    .BURST_W(BURST_W)
  ) u_rob (
    .clk            (clk),
    .rst_n          (rst_n),
    .issue_valid    (grant_valid),
    .issue_client   (grant_client),
    .issue_id       (alloc_id),
    .issue_len      (burst_len[grant_client]),
    .issue_last     (burst_last[grant_client]),
    .issue_ready    (order_ready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .resp_id        (resp_id),
    .resp_known     (resp_known),
    .free_valid     (free_valid),
    .free_id        (free_id),
    .mm_cli_rd_valid(mm_cli_rd_valid),
    .mm_cli_rd_data (mm_cli_rd_data),
    .rd_err         (rd_err),
    .busy           (rob_busy)
  );

  assign busy = (|split_busy) || !ar_empty || (reads_outstanding != '0) || rob_busy;

  logic unused_ar_status;
  assign unused_ar_status = ar_full ^ (^ar_level) ^ (^in_use);

endmodule
