// Read reorder buffer

module mfrb_mm_rob
  import mfrb_pkg::*;
#(
  parameter  int unsigned NUM_IDS     = MEM_MAX_READS,
  parameter  int unsigned BURST_W     = 4,
  parameter  int unsigned ORDER_DEPTH = MEM_MAX_READS,
  localparam int unsigned ID_W        = $clog2(NUM_IDS)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          issue_valid,
  input  logic        [MM_CLIENT_W-1:0] issue_client,
  input  logic        [       ID_W-1:0] issue_id,
  input  logic        [    BURST_W-1:0] issue_len,
  input  logic                          issue_last,
  output logic        [ MM_CLIENTS-1:0] issue_ready,
  input  logic        [   AXI_ID_W-1:0] m_axi_rid,
  input  logic        [ AXI_DATA_W-1:0] m_axi_rdata,
  input  logic        [            1:0] m_axi_rresp,
  input  logic                          m_axi_rlast,
  input  logic                          m_axi_rvalid,
  output logic                          m_axi_rready,
  output logic        [       ID_W-1:0] resp_id,
  input  logic                          resp_known,
  output logic                          free_valid,
  output logic        [       ID_W-1:0] free_id,
  output logic        [ MM_CLIENTS-1:0] mm_cli_rd_valid,
  output mm_rd_data_t [ MM_CLIENTS-1:0] mm_cli_rd_data,
  output logic                          rd_err,
  output logic                          busy
);

  localparam int unsigned ROB_DEPTH = NUM_IDS * MEM_MAX_BURST;
  localparam int unsigned ROB_ADDR_W = ID_W + BURST_W;
  localparam int unsigned ROB_WIDTH = AXI_DATA_W + 1;
  localparam int unsigned ARRIVED_W = BURST_W + 1;
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned RAM_LATENCY = 4;

  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [BURST_W-1:0] len;
    logic               last;
  } order_t;

  logic                                           r_take;
  logic                                           write_beat;
  logic        [ MM_CLIENTS-1:0]                  order_valid;
  order_t      [ MM_CLIENTS-1:0]                  order_head;
  logic        [ MM_CLIENTS-1:0]                  order_pop;
  logic                                           pick_valid;
  logic        [MM_CLIENT_W-1:0]                  pick;
  order_t                                         pick_head;
  logic        [    BURST_W-1:0]                  pick_beat;
  logic                                           pick_end;
  logic        [  ROB_WIDTH-1:0]                  read_data;

  logic                                           r_valid_q;
  logic        [       ID_W-1:0]                  r_id_q;
  logic        [ AXI_DATA_W-1:0]                  r_data_q;
  logic                                           r_err_q;
  logic        [    NUM_IDS-1:0][  ARRIVED_W-1:0] arrived_q;
  logic        [ MM_CLIENTS-1:0][    BURST_W-1:0] beat_q;
  logic        [MM_CLIENT_W-1:0]                  rr_q;
  logic        [ MM_CLIENTS-1:0]                  ready_q;
  logic        [ ROB_ADDR_W-1:0]                  read_addr_q;
  logic        [RAM_LATENCY-1:0]                  flight_valid_q;
  logic        [RAM_LATENCY-1:0][MM_CLIENT_W-1:0] flight_client_q;
  logic        [RAM_LATENCY-1:0]                  flight_last_q;
  logic                                           s1_valid_q;
  logic        [MM_CLIENT_W-1:0]                  s1_client_q;
  logic                                           s1_last_q;
  logic        [ MM_CLIENTS-1:0]                  out_valid_q;
  mm_rd_data_t                                    out_data_q;
  logic                                           rd_err_q;

  // Register the read data
  assign r_take = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_valid_q || r_take) begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_q   <= ID_W'(m_axi_rid);
      r_data_q <= m_axi_rdata;
      r_err_q  <= m_axi_rresp != RESP_OKAY;
    end
  end

  // Take every beat, the space was reserved with the ID. Ready follows the
  // synchronized reset so that it is high in the first cycle after release.
  assign m_axi_rready = rst_n;

  // Write the beat behind the ones of its ID already here
  assign resp_id = r_id_q;
  assign write_beat = r_valid_q && resp_known;

  // The pipelined RAM registers its controls and read data beside each group
  // of macros, because the buffer spans most of the die. A read returns
  // RAM_LATENCY cycles after its request, and writes stay in order with reads.
  mfrb_ram_1r1w #(
    .DEPTH    (ROB_DEPTH),
    .WIDTH    (ROB_WIDTH),
    .PIPELINED(1'b1)
  ) u_ram (
    .clk  (clk),
    .re   (flight_valid_q[0]),
    .raddr(read_addr_q),
    .rdata(read_data),
    .we   (write_beat),
    .waddr({r_id_q, arrived_q[r_id_q][BURST_W-1:0]}),
    .wdata({r_data_q, r_err_q})
  );

  // Count the beats arrived per ID
  for (genvar i = 0; i < NUM_IDS; i++) begin : g_arrived
    logic count_up;
    logic clear;

    assign count_up = write_beat && (r_id_q == ID_W'(i));
    assign clear = free_valid && (free_id == ID_W'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrived_q[i] <= '0;
      end else if (count_up || clear) begin
        arrived_q[i] <= clear ? '0 : arrived_q[i] + 1'b1;
      end
    end
  end

  // Flag failed reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_q <= 1'b0;
    end else if (rd_err_q || r_valid_q) begin
      rd_err_q <= r_valid_q && r_err_q;
    end
  end

  assign rd_err = rd_err_q;

  // Keep each client's bursts in issue order
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_order
    logic [ORDER_LEVEL_W-1:0] level;
    logic                     full;
    logic                     empty;
    logic                     unused_status;

    mfrb_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
    ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid && (issue_client == MM_CLIENT_W'(c))),
      .in_ready (issue_ready[c]),
      .in_data  ({issue_id, issue_len, issue_last}),
      .out_valid(order_valid[c]),
      .out_ready(order_pop[c]),
      .out_data (order_head[c]),
      .level    (level),
      .full     (full),
      .empty    (empty)
    );

    assign unused_status = full ^ empty ^ (^level);
  end

  // Pick a client with its next beat here, round robin
  always_comb begin
    logic [MM_CLIENT_W:0] candidate;
    pick_valid = 1'b0;
    pick = rr_q;
    for (int unsigned offset = 1; offset <= MM_CLIENTS; offset++) begin
      candidate = {1'b0, rr_q} + (MM_CLIENT_W + 1)'(offset);
      if (candidate >= (MM_CLIENT_W + 1)'(MM_CLIENTS)) begin
        candidate = candidate - (MM_CLIENT_W + 1)'(MM_CLIENTS);
      end
      if (!pick_valid && ready_q[candidate[MM_CLIENT_W-1:0]]) begin
        pick_valid = 1'b1;
        pick = candidate[MM_CLIENT_W-1:0];
      end
    end
  end

  assign pick_head = order_head[pick];
  assign pick_beat = beat_q[pick];
  assign pick_end  = pick_beat == pick_head.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (pick_valid) begin
      rr_q <= pick;
    end
  end

  // Step through the burst, free its ID after the last beat. The ready flag
  // of the next cycle is decided here, because the select over the 64 arrival
  // counts does not fit in the pick cycle. It also covers the beat after the
  // one being read now, and a client whose burst ends sits out one cycle while
  // its new head is looked up.
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_beat
    logic                 step;
    logic [ARRIVED_W-1:0] have;
    logic                 ready_now;
    logic                 ready_next;
    logic                 ready_d;

    assign step = pick_valid && (pick == MM_CLIENT_W'(c));
    assign order_pop[c] = step && pick_end;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q[c] <= '0;
      end else if (step) begin
        beat_q[c] <= pick_end ? '0 : beat_q[c] + 1'b1;
      end
    end

    assign have = arrived_q[order_head[c].id];
    assign ready_now = order_valid[c] && (have > ARRIVED_W'(beat_q[c]));
    assign ready_next = order_valid[c] && (have > ARRIVED_W'(beat_q[c]) + 1'b1);
    assign ready_d = step ? (!pick_end && ready_next) : ready_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[c] <= 1'b0;
      end else if (ready_q[c] != ready_d) begin
        ready_q[c] <= ready_d;
      end
    end
  end

  assign free_valid = pick_valid && pick_end;
  assign free_id = pick_head.id;

  // Register the RAM read request
  // The pick only loads a local register, so that no select logic drives the
  // group registers of the RAM across the die.
  always_ff @(posedge clk) begin
    if (pick_valid) begin
      read_addr_q        <= {pick_head.id, pick_beat};
      flight_client_q[0] <= pick;
      flight_last_q[0]   <= pick_end && pick_head.last;
    end
  end

  // Follow the read through the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else if ((flight_valid_q != '0) || pick_valid) begin
      flight_valid_q <= {flight_valid_q[RAM_LATENCY-2:0], pick_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 1; stage < RAM_LATENCY; stage++) begin
      if (flight_valid_q[stage-1]) begin
        flight_client_q[stage] <= flight_client_q[stage-1];
        flight_last_q[stage]   <= flight_last_q[stage-1];
      end
    end
  end

  // Mark the cycle in which the read data is out of the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_valid_q || flight_valid_q[RAM_LATENCY-1]) begin
      s1_valid_q <= flight_valid_q[RAM_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (flight_valid_q[RAM_LATENCY-1]) begin
      s1_client_q <= flight_client_q[RAM_LATENCY-1];
      s1_last_q   <= flight_last_q[RAM_LATENCY-1];
    end
  end

  // Register the client outputs
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_out
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[c] <= 1'b0;
      end else if (out_valid_q[c] || s1_valid_q) begin
        out_valid_q[c] <= s1_valid_q && (s1_client_q == MM_CLIENT_W'(c));
      end
    end

    assign mm_cli_rd_data[c] = out_data_q;
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      out_data_q.data <= read_data[ROB_WIDTH-1:1];
      out_data_q.err  <= read_data[0];
      out_data_q.last <= s1_last_q;
    end
  end

  assign mm_cli_rd_valid = out_valid_q;
  assign busy = r_valid_q || (flight_valid_q != '0) || s1_valid_q || (|out_valid_q) ||
                (|order_valid);

  logic unused_rlast;
  assign unused_rlast = m_axi_rlast;

endmodule
