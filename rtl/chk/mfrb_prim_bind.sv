// Checker binds for the primitives

bind mfrb_fifo mfrb_fifo_chk #(
  .WIDTH       (WIDTH),
  .DEPTH       (DEPTH),
  .FILL_LATENCY(0)
) u_fifo_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .level    (level),
  .full     (full),
  .empty    (empty)
);

bind mfrb_fifo_ram mfrb_fifo_chk #(
  .WIDTH       (WIDTH),
  .DEPTH       (DEPTH),
  .FILL_LATENCY(2)
) u_fifo_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .level    (level),
  .full     (full),
  .empty    (empty)
);

bind mfrb_ram_1r1w mfrb_ram_chk #(
  .DEPTH       (DEPTH),
  .WIDTH       (WIDTH),
  .READ_LATENCY(READ_LATENCY),
  .WRITE_FIRST (PIPELINED && !REGISTER_WRITE)
) u_ram_chk (
  .clk  (clk),
  .re   (re),
  .raddr(raddr),
  .rdata(rdata),
  .we   (we),
  .waddr(waddr),
  .wdata(wdata)
);

bind mfrb_ram_sp mfrb_ram_chk #(
  .DEPTH       (DEPTH),
  .WIDTH       (WIDTH),
  .READ_LATENCY(READ_LATENCY)
) u_ram_chk (
  .clk  (clk),
  .re   (en && !we),
  .raddr(addr),
  .rdata(rdata),
  .we   (en && we),
  .waddr(addr),
  .wdata(wdata)
);
