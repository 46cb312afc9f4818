// FDMT ping-pong block buffers

module mfrb_fdmt_on_buf
  import mfrb_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    seq_buf_wr_half,
  input  logic                    seq_buf_rd_half,
  input  buf_wr_t [BUF_PORTS-1:0] ini_buf_wr,
  input  buf_wr_t [BUF_PORTS-1:0] lan_buf_wr,
  input  buf_rd_t [BUF_PORTS-1:0] lan_buf_rd,
  output row_t    [BUF_PORTS-1:0] buf_lan_rdata,
  input  buf_rd_t [BUF_PORTS-1:0] out_buf_rd,
  output row_t    [BUF_PORTS-1:0] buf_out_rdata
);

  // The iteration reads one half and the output reader the other, so every
  // RAM has exactly one reader at a time.

  row_t    [          1:0][ BUF_PORTS-1:0] half_rdata;
  buf_wr_t [BUF_PORTS-1:0]                 write_port;
  logic    [BUF_PORTS-1:0]                 write_q;
  logic    [BUF_PORTS-1:0]                 write_half_q;
  logic    [BUF_PORTS-1:0][BUF_ADDR_W-1:0] write_addr_q;
  row_t    [BUF_PORTS-1:0]                 write_data_q;

  // Merge the writers, only one of which runs at a time
  for (genvar port = 0; port < BUF_PORTS; port++) begin : g_merge
    assign write_port[port] = ini_buf_wr[port].we ? ini_buf_wr[port] : lan_buf_wr[port];
  end

  // Register the merged write with its half, so the port decode and the merge
  // end here and not in the RAM groups. A write then reaches its RAM one cycle
  // later than a read issued in the same cycle. No reader asks for a row
  // earlier than two cycles after its write, which the bound checker asserts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      for (int port = 0; port < BUF_PORTS; port++) begin
        if (write_port[port].we || write_q[port]) begin
          write_q[port] <= write_port[port].we;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < BUF_PORTS; port++) begin
      if (write_port[port].we) begin
        write_half_q[port] <= seq_buf_wr_half;
        write_addr_q[port] <= write_port[port].addr;
        write_data_q[port] <= write_port[port].data;
      end
    end
  end

  for (genvar port = 0; port < BUF_PORTS; port++) begin : g_port
    logic                        rd_half_q;
    logic [BUF_READ_LATENCY-1:0] steer_half_q;

    // Register the read half, one copy per port. It changes only between
    // iterations, when nothing reads, and the checker asserts that no read
    // comes in the cycle after a change.
    (* keep *)
    always_ff @(posedge clk) begin
      rd_half_q <= seq_buf_rd_half;
    end

    // Delay it to the returning data, kept per port for the same fanout
    (* keep *)
    always_ff @(posedge clk) begin
      steer_half_q <= {steer_half_q[BUF_READ_LATENCY-2:0], rd_half_q};
    end

    for (genvar half = 0; half < 2; half++) begin : g_half
      logic                  read_enable;
      logic [BUF_ADDR_W-1:0] read_addr;
      logic                  write_enable;

      assign read_enable = (rd_half_q == 1'(half)) ? lan_buf_rd[port].re : out_buf_rd[port].re;
      assign read_addr = (rd_half_q == 1'(half)) ? lan_buf_rd[port].addr : out_buf_rd[port].addr;
      assign write_enable = write_q[port] && (write_half_q[port] == 1'(half));

      mfrb_ram_1r1w #(
        .DEPTH           (BUF_BANK_DEPTH),
        .WIDTH           (ROW_BITS),
        .PIPELINED       (1'b1),
        .EXPECTED_LATENCY(BUF_READ_LATENCY)
      ) u_ram (
        .clk  (clk),
        .re   (read_enable),
        .raddr(read_addr),
        .rdata(half_rdata[half][port]),
        .we   (write_enable),
        .waddr(write_addr_q[port]),
        .wdata(write_data_q[port])
      );
    end

    // Steer the read data to the reader of each half
    assign buf_lan_rdata[port] = half_rdata[steer_half_q[BUF_READ_LATENCY-1]][port];
    assign buf_out_rdata[port] = half_rdata[!steer_half_q[BUF_READ_LATENCY-1]][port];
  end

endmodule
