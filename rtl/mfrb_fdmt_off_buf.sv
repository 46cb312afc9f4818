// Off-chip FDMT ping-pong iteration buffers

module mfrb_fdmt_off_buf
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              rd_en,
  input  logic                              rd_half,
  input  logic [LANES-1:0][BANK_ADDR_W-1:0] rd_addr,
  output logic [LANES-1:0][ ROW_DATA_W-1:0] rd_data,
  input  logic [LANES-1:0]                  wr_en,
  input  logic                              wr_half,
  input  logic [LANES-1:0][BANK_ADDR_W-1:0] wr_addr,
  input  logic [LANES-1:0][ ROW_DATA_W-1:0] wr_data
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned PARTS = 2;
  localparam int unsigned RAM_LATENCY = 4;
  localparam int unsigned READ_LATENCY = RAM_LATENCY + 1;

  // Split each bank at its top power of two. In the full configuration the
  // lower part is eight rows of macros, the most that the pipelined wrapper
  // selects in one step, and the upper part is one row of small macros.
  localparam int unsigned LOW_ADDR_W = BANK_ADDR_W - 1;
  localparam int unsigned LOW_DEPTH = 1 << LOW_ADDR_W;
  localparam int unsigned HIGH_DEPTH = BANK_DEPTH - LOW_DEPTH;
  localparam int unsigned HIGH_ADDR_W = (HIGH_DEPTH > 1) ? $clog2(HIGH_DEPTH) : 1;

  typedef struct packed {
    logic             half;
    logic [LANES-1:0] upper;
  } select_t;

  logic    [      HALVES-1:0][LANES-1:0][      PARTS-1:0][ROW_DATA_W-1:0] part_rdata;
  logic    [       LANES-1:0]                                             rd_upper;
  logic    [       LANES-1:0]                                             wr_upper;
  logic    [      HALVES-1:0][LANES-1:0][      PARTS-1:0]                 read_next;
  logic    [      HALVES-1:0][LANES-1:0][      PARTS-1:0]                 read_q;
  logic    [      HALVES-1:0][LANES-1:0][BANK_ADDR_W-1:0]                 raddr_q;
  logic    [READ_LATENCY-1:0]                                             read_valid_q;
  select_t [READ_LATENCY-1:0]                                             select_q;

  // Check the latency that the lanes count on
  if (READ_LATENCY != ITER_BUF_LATENCY) begin : g_latency_check
    $error(
        "the iteration buffer reads in %0d cycles, but ITER_BUF_LATENCY is %0d",
        READ_LATENCY,
        ITER_BUF_LATENCY
    );
  end

  for (genvar b = 0; b < LANES; b++) begin : g_upper
    assign rd_upper[b] = rd_addr[b][BANK_ADDR_W-1];
    assign wr_upper[b] = wr_addr[b][BANK_ADDR_W-1];
  end

  // Register each read request per half and bank. The accept decision of the
  // lanes then ends here, and no register drives more than one bank.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < LANES; b++) begin
        read_next[h][b][0] = rd_en && (rd_half == h[0]) && !rd_upper[b];
        read_next[h][b][1] = rd_en && (rd_half == h[0]) && rd_upper[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (rd_en || (read_q != '0)) begin
      read_q <= read_next;
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_request
    always_ff @(posedge clk) begin
      if (rd_en && (rd_half == h[0])) begin
        raddr_q[h] <= rd_addr;
      end
    end
  end

  // Each half holds one iteration, rows alternate between two banks by
  // their index so that two neighboring rows read or write in one cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < LANES; b++) begin : g_bank
      mfrb_ram_1r1w #(
        .DEPTH           (LOW_DEPTH),
        .WIDTH           (ROW_DATA_W),
        .PIPELINED       (1'b1),
        .EXPECTED_LATENCY(RAM_LATENCY)
      ) u_ram_low (
        .clk  (clk),
        .re   (read_q[h][b][0]),
        .raddr(raddr_q[h][b][LOW_ADDR_W-1:0]),
        .rdata(part_rdata[h][b][0]),
        .we   (wr_en[b] && (wr_half == h[0]) && !wr_upper[b]),
        .waddr(wr_addr[b][LOW_ADDR_W-1:0]),
        .wdata(wr_data[b])
      );

      mfrb_ram_1r1w #(
        .DEPTH           (HIGH_DEPTH),
        .WIDTH           (ROW_DATA_W),
        .PIPELINED       (1'b1),
        .EXPECTED_LATENCY(RAM_LATENCY)
      ) u_ram_high (
        .clk  (clk),
        .re   (read_q[h][b][1]),
        .raddr(HIGH_ADDR_W'(raddr_q[h][b][LOW_ADDR_W-1:0])),
        .rdata(part_rdata[h][b][1]),
        .we   (wr_en[b] && (wr_half == h[0]) && wr_upper[b]),
        .waddr(HIGH_ADDR_W'(wr_addr[b][LOW_ADDR_W-1:0])),
        .wdata(wr_data[b])
      );
    end
  end

  // Follow the half and part of each read to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else if (rd_en || (read_valid_q != '0)) begin
      read_valid_q <= READ_LATENCY'({read_valid_q, rd_en});
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      select_q[0] <= '{half: rd_half, upper: rd_upper};
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      if (read_valid_q[stage-1]) begin
        select_q[stage] <= select_q[stage-1];
      end
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_select
    assign rd_data[b] = part_rdata[select_q[READ_LATENCY-1].half][b][select_q[READ_LATENCY-1].upper[b]];
  end

endmodule
