// Off-chip FDMT ping-pong iteration buffers

module mfrb_fdmt_off_buf
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                              clk,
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

  logic [HALVES-1:0][LANES-1:0][ROW_DATA_W-1:0] half_rdata;
  logic                                         rd_half_q;

  // Each half holds one iteration, rows alternate between two banks by
  // their index so that two neighboring rows read or write in one cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < LANES; b++) begin : g_bank
      mfrb_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ROW_DATA_W)
      ) u_ram (
        .clk  (clk),
        .re   (rd_en && (rd_half == h[0])),
        .raddr(rd_addr[b]),
        .rdata(half_rdata[h][b]),
        .we   (wr_en[b] && (wr_half == h[0])),
        .waddr(wr_addr[b]),
        .wdata(wr_data[b])
      );
    end
  end

  // Remember the half of the read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_half_q <= rd_half;
    end
  end

  assign rd_data = half_rdata[rd_half_q];

endmodule
