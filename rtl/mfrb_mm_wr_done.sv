// Write response tracking and completion

module mfrb_mm_wr_done
  import mfrb_pkg::*;
#(
  parameter  int unsigned TRACK_DEPTH = 32,
  localparam int unsigned COUNT_W     = $clog2(MM_CLIENTS * TRACK_DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   issue_valid,
  input  logic [MM_CLIENT_W-1:0] issue_client,
  input  logic                   issue_mark,
  output logic [ MM_CLIENTS-1:0] issue_ready,
  input  logic [   AXI_ID_W-1:0] m_axi_bid,
  input  logic [            1:0] m_axi_bresp,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  output logic [ MM_CLIENTS-1:0] mm_cli_wr_done,
  output logic [ MM_CLIENTS-1:0] mm_cli_wr_done_err,
  output logic [    COUNT_W-1:0] writes_outstanding,
  output logic                   wr_err,
  output logic                   busy
);

  localparam int unsigned TRACK_LEVEL_W = $clog2(TRACK_DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                  b_take;
  logic                  retire;
  logic [MM_CLIENTS-1:0] track_valid;
  logic [MM_CLIENTS-1:0] track_mark;
  logic [MM_CLIENTS-1:0] track_pop;
  logic [MM_CLIENTS-1:0] track_empty;

  logic                  b_valid_q;
  logic [  AXI_ID_W-1:0] b_id_q;
  logic                  b_err_q;
  logic [MM_CLIENTS-1:0] err_sticky_q;
  logic [MM_CLIENTS-1:0] done_q;
  logic [MM_CLIENTS-1:0] done_err_q;
  logic [   COUNT_W-1:0] outstanding_q;
  logic                  wr_err_q;

  // Take every response. Ready follows the synchronized reset so that it is
  // high in the first cycle after release.
  assign m_axi_bready = rst_n;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_valid_q || b_take) begin
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_id_q  <= m_axi_bid;
      b_err_q <= m_axi_bresp != RESP_OKAY;
    end
  end

  // Keep each client's bursts in order, one ID returns its responses in order
  for (genvar c = 0; c < MM_CLIENTS; c++) begin : g_client
    logic [TRACK_LEVEL_W-1:0] level;
    logic                     full;
    logic                     unused_status;
    logic                     hit;

    mfrb_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK_DEPTH)
    ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid && (issue_client == MM_CLIENT_W'(c))),
      .in_ready (issue_ready[c]),
      .in_data  (issue_mark),
      .out_valid(track_valid[c]),
      .out_ready(track_pop[c]),
      .out_data (track_mark[c]),
      .level    (level),
      .full     (full),
      .empty    (track_empty[c])
    );

    assign unused_status = full ^ (^level);
    assign hit = b_valid_q && (b_id_q == AXI_ID_W'(c));
    assign track_pop[c] = hit && track_valid[c];

    // Gather errors up to the next marked burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_sticky_q[c] <= 1'b0;
      end else if (track_pop[c]) begin
        err_sticky_q[c] <= !track_mark[c] && (err_sticky_q[c] || b_err_q);
      end
    end

    // Signal the completion of a marked burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[c] <= 1'b0;
        done_err_q[c] <= 1'b0;
      end else if (done_q[c] || track_pop[c]) begin
        done_q[c] <= track_pop[c] && track_mark[c];
        done_err_q[c] <= track_pop[c] && track_mark[c] && (err_sticky_q[c] || b_err_q);
      end
    end
  end

  // Count the bursts waiting for a response
  assign retire = |track_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue_valid != retire) begin
      outstanding_q <= issue_valid ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Flag failed writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_q <= 1'b0;
    end else if (wr_err_q || b_valid_q) begin
      wr_err_q <= b_valid_q && b_err_q;
    end
  end

  assign mm_cli_wr_done = done_q;
  assign mm_cli_wr_done_err = done_err_q;
  assign writes_outstanding = outstanding_q;
  assign wr_err = wr_err_q;
  assign busy = b_valid_q || (|done_q) || !(&track_empty) || (outstanding_q != '0);

endmodule
