// Memory manager write path

module mfrb_mm_wr
  import mfrb_pkg::*;
#(
  parameter  int unsigned BURST_W       = 4,
  parameter  int unsigned DATA_DEPTH    = 64,
  parameter  int unsigned BACKLOG_MAX   = 32,
  parameter  int unsigned IDLE_CLOSE    = 8,
  parameter  int unsigned TRACK_DEPTH   = 32,
  parameter  int unsigned CREDIT_PERIOD = 128,
  parameter  int unsigned CREDIT_STEP   = 7,
  parameter  int unsigned CREDIT_MAX    = 64,
  localparam int unsigned COUNT_W       = $clog2(MM_CLIENTS * TRACK_DEPTH + 1)
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          halt,
  input  logic        [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] weight,
  input  logic        [MM_CLIENTS-1:0]                  cli_mm_wr_valid,
  input  mm_wr_beat_t [MM_CLIENTS-1:0]                  cli_mm_wr_beat,
  input  logic                                          rw_mm_wr_fill,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_ready,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done,
  output logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done_err,
  output logic        [  AXI_ID_W-1:0]                  m_axi_awid,
  output logic        [AXI_ADDR_W-1:0]                  m_axi_awaddr,
  output logic        [ AXI_LEN_W-1:0]                  m_axi_awlen,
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
  output logic        [   COUNT_W-1:0]                  writes_outstanding,
  output logic                                          wr_err,
  output logic                                          busy
);

  localparam int unsigned DATA_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned W_DEPTH = 3;
  localparam int unsigned AW_LEVEL_W = $clog2(AW_DEPTH + 1);
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned W_LEVEL_W = $clog2(W_DEPTH + 1);
  localparam logic [W_LEVEL_W-1:0] W_FULL = W_LEVEL_W'(W_DEPTH);
  localparam int unsigned AHEAD_W = $clog2(ORDER_DEPTH + AW_DEPTH + 1);
  localparam int unsigned BACKLOG_W = $clog2(BACKLOG_MAX + 1);
  localparam logic [BACKLOG_W-1:0] BACKLOG_ROOM = BACKLOG_W'(BACKLOG_MAX - MEM_MAX_BURST);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]    len;
  } aw_entry_t;

  typedef struct packed {
    logic [MM_CLIENTS-1:0] client;
    logic [BURST_W-1:0]    len;
  } order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  logic      [   MM_CLIENTS-1:0]                 desc_valid;
  logic      [   MM_CLIENTS-1:0][MEM_ADDR_W-1:0] desc_addr;
  logic      [   MM_CLIENTS-1:0][   BURST_W-1:0] desc_len;
  logic      [   MM_CLIENTS-1:0]                 desc_mark;
  logic      [   MM_CLIENTS-1:0]                 beat_fill;
  logic      [   MM_CLIENTS-1:0]                 desc_fill;
  logic      [   MM_CLIENTS-1:0]                 data_valid;
  logic      [   MM_CLIENTS-1:0][    DATA_W-1:0] data;
  logic      [   MM_CLIENTS-1:0]                 data_take;
  logic      [   MM_CLIENTS-1:0]                 comb_busy;
  logic      [   MM_CLIENTS-1:0]                 track_ready;
  logic      [   MM_CLIENTS-1:0]                 request;
  logic                                          arb_enable;
  logic                                          grant_valid;
  logic      [   MM_CLIENTS-1:0]                 grant;
  logic      [  MM_CLIENT_W-1:0]                 grant_client;
  logic                                          aw_in_ready;
  aw_entry_t                                     aw_in;
  aw_entry_t                                     aw_out;
  logic      [   AW_LEVEL_W-1:0]                 aw_level;
  logic                                          aw_full;
  logic                                          aw_empty;
  logic                                          order_in_ready;
  order_t                                        order_in;
  logic                                          order_valid;
  order_t                                        order_head;
  logic                                          order_pop;
  logic      [ORDER_LEVEL_W-1:0]                 order_level;
  logic                                          order_full;
  logic                                          order_empty;
  logic                                          aw_sent;
  logic                                          send_beat;
  logic                                          send_end;
  logic                                          start;
  logic                                          w_sent;
  logic      [    W_LEVEL_W-1:0]                 w_level_next;
  logic                                          send_next;
  logic      [   MM_CLIENTS-1:0]                 send_sel_next;
  logic      [   MM_CLIENTS-1:0]                 pull_next;
  logic                                          w_in_ready;
  w_entry_t                                      w_select;
  logic      [      W_LEVEL_W:0]                 w_claimed;
  w_entry_t                                      w_out;
  logic      [    W_LEVEL_W-1:0]                 w_level;
  logic                                          w_full;
  logic                                          w_empty;
  logic                                          done_busy;
  logic      [        BURST_W:0]                 grant_beats;

  logic                                          send_q;
  logic      [   MM_CLIENTS-1:0]                 send_sel_q;
  logic      [   MM_CLIENTS-1:0]                 pull_q;
  logic      [      BURST_W-1:0]                 send_len_q;
  logic      [      BURST_W-1:0]                 send_beat_q;
  logic      [      AHEAD_W-1:0]                 aw_ahead_q;
  logic      [    BACKLOG_W-1:0]                 backlog_q;
  logic                                          staged_valid_q;
  w_entry_t                                      staged_q;

  // Only the ring writer sends gap-fill beats
  always_comb begin
    beat_fill = '0;
    beat_fill[MM_RING_WRITER] = rw_mm_wr_fill;
  end

  // Combine each client's beats into bursts
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_comb
    mfrb_mm_wr_comb #(
      .BURST_W   (BURST_W),
      .DATA_DEPTH(DATA_DEPTH),
      .IDLE_CLOSE(IDLE_CLOSE)
    ) u_comb (
      .clk       (clk),
      .rst_n     (rst_n),
      .halt      (halt),
      .beat_valid(cli_mm_wr_valid[c]),
      .beat      (cli_mm_wr_beat[c]),
      .beat_fill (beat_fill[c]),
      .beat_ready(mm_cli_wr_ready[c]),
      .desc_valid(desc_valid[c]),
      .desc_addr (desc_addr[c]),
      .desc_len  (desc_len[c]),
      .desc_mark (desc_mark[c]),
      .desc_fill (desc_fill[c]),
      .desc_take (grant[c]),
      .data_valid(data_valid[c]),
      .data      (data[c]),
      .data_take (data_take[c]),
      .busy      (comb_busy[c])
    );
  end

  // Pick one burst a cycle. Grants stop while more than 16 beats wait for the
  // data channel, so that the weights act where the bandwidth is decided and
  // not on a queue that runs ahead of it.
  assign request = desc_valid & track_ready;
  assign arb_enable = aw_in_ready && order_in_ready && (backlog_q <= BACKLOG_ROOM);

  mfrb_mm_arb #(
    .BURST_W      (BURST_W),
    .CREDIT_PERIOD(CREDIT_PERIOD),
    .CREDIT_STEP  (CREDIT_STEP),
    .CREDIT_MAX   (CREDIT_MAX)
  ) u_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .request_len (desc_len),
    .ring_fill   (desc_fill[MM_RING_WRITER]),
    .weight      (weight),
    .enable      (arb_enable),
    .grant_valid (grant_valid),
    .grant       (grant),
    .grant_client(grant_client)
  );

  // Count the beats granted and not yet sent
  assign grant_beats = (BURST_W + 1)'(desc_len[grant_client]) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= '0;
    end else if (grant_valid || send_beat) begin
      backlog_q <= backlog_q + (grant_valid ? BACKLOG_W'(grant_beats) : '0) - BACKLOG_W'(send_beat);
    end
  end

  // Queue the write address, the ID is the client
  assign aw_in.id   = AXI_ID_W'(grant_client);
  assign aw_in.addr = desc_addr[grant_client];
  assign aw_in.len  = desc_len[grant_client];

  mfrb_fifo #(
    .WIDTH($bits(aw_entry_t)),
    .DEPTH(AW_DEPTH)
  ) u_aw_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (grant_valid),
    .in_ready (aw_in_ready),
    .in_data  (aw_in),
    .out_valid(m_axi_awvalid),
    .out_ready(m_axi_awready),
    .out_data (aw_out),
    .level    (aw_level),
    .full     (aw_full),
    .empty    (aw_empty)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = {aw_out.addr, MEM_BEAT_SHIFT'(0)};
  assign m_axi_awlen = AXI_LEN_W'(aw_out.len);

  // Queue the data order, the client one-hot
  assign order_in.client = grant;
  assign order_in.len = desc_len[grant_client];

  mfrb_fifo #(
    .WIDTH($bits(order_t)),
    .DEPTH(ORDER_DEPTH)
  ) u_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (grant_valid),
    .in_ready (order_in_ready),
    .in_data  (order_in),
    .out_valid(order_valid),
    .out_ready(order_pop),
    .out_data (order_head),
    .level    (order_level),
    .full     (order_full),
    .empty    (order_empty)
  );

  // Count the addresses sent ahead of their data. A burst starts only after
  // its address has left, so no data beat comes before its address.
  assign aw_sent = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_sent != start) begin
      aw_ahead_q <= aw_sent ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  // Send the beats of one burst at a time. A beat leaves its combiner in a
  // cycle in which the registered pull and the combiner's registered valid
  // are both high. A pull that finds the output stage refilling is repeated.
  assign send_beat = |(pull_q & data_valid);
  assign send_end = send_beat && (send_beat_q == send_len_q);
  assign start = order_valid && (aw_ahead_q != '0) && (!send_q || send_end);
  assign order_pop = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q <= 1'b0;
    end else if (start || send_end) begin
      send_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_sel_q <= '0;
    end else if (start) begin
      send_sel_q <= order_head.client;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      send_len_q <= order_head.len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_beat_q <= '0;
    end else if (send_beat) begin
      send_beat_q <= send_end ? '0 : send_beat_q + 1'b1;
    end
  end

  // Decide the pull of the next cycle now. A beat pulled in the next cycle is
  // staged one cycle later and pushed into the data queue then, so the room is
  // counted with the staged beat and the beat sent in this cycle, and a pulled
  // beat always finds room. The combiner pops on the pull alone, so the send
  // logic never returns a pop in the cycle that it sees the valid.
  assign w_sent = m_axi_wvalid && m_axi_wready;
  assign w_level_next = w_level + W_LEVEL_W'(staged_valid_q) - W_LEVEL_W'(w_sent);
  assign w_claimed = (W_LEVEL_W + 1)'(w_level_next) + (W_LEVEL_W + 1)'(send_beat);
  assign send_next = start || (send_q && !send_end);
  assign send_sel_next = start ? order_head.client : send_sel_q;
  assign pull_next = (send_next && (w_claimed < (W_LEVEL_W + 1)'(W_FULL))) ? send_sel_next : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_q <= '0;
    end else if (pull_q != pull_next) begin
      pull_q <= pull_next;
    end
  end

  assign data_take = pull_q;

  // Select the beat by the one-hot burst client
  always_comb begin
    w_select = '0;
    for (int unsigned c = 0; c < MM_CLIENTS; c++) begin
      if (send_sel_q[c]) begin
        {w_select.data, w_select.strb} = {w_select.data, w_select.strb} | data[c];
      end
    end
    w_select.last = send_beat_q == send_len_q;
  end

  // Stage the beat before the data queue. The data register loads on the
  // registered pull, so no combiner valid reaches the wide enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
    end else if (staged_valid_q != send_beat) begin
      staged_valid_q <= send_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (pull_q != '0) begin
      staged_q <= w_select;
    end
  end

  // Queue the data beats
  mfrb_fifo #(
    .WIDTH($bits(w_entry_t)),
    .DEPTH(W_DEPTH)
  ) u_w_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (staged_valid_q),
    .in_ready (w_in_ready),
    .in_data  (staged_q),
    .out_valid(m_axi_wvalid),
    .out_ready(m_axi_wready),
    .out_data (w_out),
    .level    (w_level),
    .full     (w_full),
    .empty    (w_empty)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // Track the responses
  mfrb_mm_wr_done #(
    .TRACK_DEPTH(TRACK_DEPTH)
  ) u_done (
    .clk               (clk),
    .rst_n             (rst_n),
    .issue_valid       (grant_valid),
    .issue_client      (grant_client),
    .issue_mark        (desc_mark[grant_client]),
    .issue_ready       (track_ready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .mm_cli_wr_done    (mm_cli_wr_done),
    .mm_cli_wr_done_err(mm_cli_wr_done_err),
    .writes_outstanding(writes_outstanding),
    .wr_err            (wr_err),
    .busy              (done_busy)
  );

  assign busy = (|comb_busy) || !aw_empty || !order_empty || send_q || staged_valid_q || !w_empty ||
      done_busy;

  // The pull looks ahead at the data queue's room, so its ready is left to the checker
  logic unused_status;
  assign unused_status = aw_full ^ order_full ^ w_full ^ w_in_ready ^ (^aw_level) ^ (^order_level) ^
                         (^desc_fill[MM_CLIENTS-1:1]);

endmodule
