// RAM-backed FIFO with a flop output stage

module mfrb_fifo_ram #(
  parameter  int unsigned WIDTH       = 8,
  parameter  int unsigned DEPTH       = 64,
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   in_valid,
  output logic                   in_ready,
  input  logic [      WIDTH-1:0] in_data,
  output logic                   out_valid,
  input  logic                   out_ready,
  output logic [      WIDTH-1:0] out_data,
  output logic [LEVEL_WIDTH-1:0] level,
  output logic                   full,
  output logic                   empty
);

  // Entries wait in the RAM and are read ahead into a three-entry flop
  // stage. The read decision looks only at registered state, and three
  // entries cover the one-cycle RAM latency with a pop in every cycle. A push
  // that finds the RAM empty and no read in flight goes straight to the stage.

  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_LEVEL_WIDTH = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_WIDTH-1:0] ADDR_LAST = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_FULL = LEVEL_WIDTH'(DEPTH);
  localparam logic [STAGE_LEVEL_WIDTH-1:0] STAGE_FULL = STAGE_LEVEL_WIDTH'(STAGE_DEPTH);

  logic                         push;
  logic                         pop;
  logic                         ram_empty;
  logic [STAGE_LEVEL_WIDTH-1:0] stage_claimed;
  logic                         bypass;
  logic                         ram_write;
  logic                         ram_read;
  logic [            WIDTH-1:0] ram_rdata;
  logic                         stage_push;
  logic                         stage_in_ready;
  logic [            WIDTH-1:0] stage_in_data;
  logic [STAGE_LEVEL_WIDTH-1:0] stage_level;
  logic                         stage_full;
  logic                         stage_empty;
  logic                         stage_flags_unused;
  logic [      LEVEL_WIDTH-1:0] level_next;
  logic                         status_enable;

  logic [       ADDR_WIDTH-1:0] write_ptr_q;
  logic [       ADDR_WIDTH-1:0] read_ptr_q;
  logic [      LEVEL_WIDTH-1:0] ram_count_q;
  logic                         read_pending_q;
  logic [      LEVEL_WIDTH-1:0] level_q;
  logic                         full_q;
  logic                         empty_q;
  logic                         in_ready_q;

  // Decode the handshakes
  assign push = in_valid && in_ready_q;
  assign pop = out_valid && out_ready;

  // Count stage entries present or on their way
  assign stage_claimed = stage_level + STAGE_LEVEL_WIDTH'(read_pending_q);
  assign ram_empty = ram_count_q == '0;

  // Choose between bypass, RAM write and RAM read
  assign bypass = push && ram_empty && !read_pending_q && stage_in_ready;
  assign ram_write = push && !bypass;
  assign ram_read = !ram_empty && (stage_claimed != STAGE_FULL);

  // Advance the RAM pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (ram_write) begin
      write_ptr_q <= (write_ptr_q == ADDR_LAST) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (ram_read) begin
      read_ptr_q <= (read_ptr_q == ADDR_LAST) ? '0 : read_ptr_q + 1'b1;
    end
  end

  // Count the RAM entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (ram_write != ram_read) begin
      ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
    end
  end

  // Track the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (ram_read || read_pending_q) begin
      read_pending_q <= ram_read;
    end
  end

  // Store the entries
  // The pointers meet only when the RAM is empty or full, so a read and a
  // write never share an address.
  mfrb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk  (clk),
    .re   (ram_read),
    .raddr(read_ptr_q),
    .rdata(ram_rdata),
    .we   (ram_write),
    .waddr(write_ptr_q),
    .wdata(in_data)
  );

  // Fill the output stage
  assign stage_push = read_pending_q || bypass;
  assign stage_in_data = read_pending_q ? ram_rdata : in_data;

  mfrb_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(STAGE_DEPTH)
  ) u_stage (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (stage_push),
    .in_ready (stage_in_ready),
    .in_data  (stage_in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (stage_level),
    .full     (stage_full),
    .empty    (stage_empty)
  );

  assign stage_flags_unused = stage_full || stage_empty;

  // Count the entries
  assign level_next = level_q + LEVEL_WIDTH'(push) - LEVEL_WIDTH'(pop);
  assign status_enable = push || pop || !in_ready_q;

  // in_ready stays low in reset and in the first cycle after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
      in_ready_q <= 1'b0;
    end else if (status_enable) begin
      level_q <= level_next;
      full_q <= level_next == LEVEL_FULL;
      empty_q <= level_next == '0;
      in_ready_q <= level_next != LEVEL_FULL;
    end
  end

  assign in_ready = in_ready_q;
  assign level = level_q;
  assign full = full_q;
  assign empty = empty_q;

endmodule
