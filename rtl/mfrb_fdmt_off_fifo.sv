// Off-chip FDMT FIFO with clear

module mfrb_fdmt_off_fifo #(
  parameter  int unsigned WIDTH       = 8,
  parameter  int unsigned DEPTH       = 64,
  parameter  bit          PIPELINED   = 1'b0,
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  input  logic                   in_valid,
  output logic                   in_ready,
  input  logic [      WIDTH-1:0] in_data,
  output logic                   out_valid,
  input  logic                   out_ready,
  output logic [      WIDTH-1:0] out_data,
  output logic [LEVEL_WIDTH-1:0] level
);

  // The RAM feeds a flop stage of two entries more than its read latency,
  // which keeps one pop a cycle while the read decision uses registered counts
  // only. A FIFO no deeper than that stage keeps its entries in the stage and
  // has no RAM.

  localparam int unsigned READ_LATENCY = PIPELINED ? 4 : 1;
  localparam int unsigned STAGE_LIMIT = READ_LATENCY + 2;
  localparam bit USE_RAM = DEPTH > STAGE_LIMIT;
  localparam int unsigned STAGE_DEPTH = USE_RAM ? STAGE_LIMIT : DEPTH;
  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned HEAD_W = (STAGE_DEPTH > 1) ? $clog2(STAGE_DEPTH) : 1;
  localparam logic [HEAD_W-1:0] HEAD_LAST = HEAD_W'(STAGE_DEPTH - 1);
  localparam logic [STAGE_W-1:0] STAGE_FULL = STAGE_W'(STAGE_DEPTH);

  logic                              push;
  logic                              pop;
  logic                              stage_push;
  logic [      WIDTH-1:0]            stage_in;
  logic [     HEAD_W-1:0]            stage_tail;
  logic [LEVEL_WIDTH-1:0]            level_next;

  logic [STAGE_DEPTH-1:0][WIDTH-1:0] stage_q;
  logic [     HEAD_W-1:0]            stage_head_q;
  logic [    STAGE_W-1:0]            stage_count_q;
  logic [LEVEL_WIDTH-1:0]            level_q;
  logic                              in_ready_q;

  // Decode the handshakes
  assign push = in_valid && in_ready_q;
  assign pop  = out_valid && out_ready;

  if (USE_RAM) begin : g_ram
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam logic [ADDR_WIDTH-1:0] ADDR_LAST = ADDR_WIDTH'(DEPTH - 1);

    logic                    ram_empty;
    logic [     STAGE_W-1:0] in_flight;
    logic [     STAGE_W-1:0] claimed;
    logic                    bypass;
    logic                    ram_write;
    logic                    ram_read;
    logic [       WIDTH-1:0] ram_rdata;

    logic [  ADDR_WIDTH-1:0] write_ptr_q;
    logic [  ADDR_WIDTH-1:0] read_ptr_q;
    logic [ LEVEL_WIDTH-1:0] ram_count_q;
    logic [READ_LATENCY-1:0] read_pending_q;

    // Count stage entries present or on their way
    always_comb begin
      in_flight = '0;
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        in_flight += STAGE_W'(read_pending_q[stage]);
      end
    end

    assign claimed = stage_count_q + in_flight;

    // Choose between bypass, RAM write and RAM read
    assign ram_empty = ram_count_q == '0;
    assign bypass = push && ram_empty && (read_pending_q == '0) && (claimed != STAGE_FULL);
    assign ram_write = push && !bypass;
    assign ram_read = !ram_empty && (claimed != STAGE_FULL);

    // Advance the RAM pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
      end else if (clear) begin
        write_ptr_q <= '0;
      end else if (ram_write) begin
        write_ptr_q <= (write_ptr_q == ADDR_LAST) ? '0 : write_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (clear) begin
        read_ptr_q <= '0;
      end else if (ram_read) begin
        read_ptr_q <= (read_ptr_q == ADDR_LAST) ? '0 : read_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (clear) begin
        ram_count_q <= '0;
      end else if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    // Follow each read to its data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= '0;
      end else if (clear) begin
        read_pending_q <= '0;
      end else if (ram_read || (read_pending_q != '0)) begin
        read_pending_q <= READ_LATENCY'({read_pending_q, ram_read});
      end
    end

    // Store the entries
    // The pointers meet only when the RAM is empty or full, so a read and a
    // write never share an address.
    mfrb_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .PIPELINED(PIPELINED)
    ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr_q),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(write_ptr_q),
      .wdata(in_data)
    );

    assign stage_push = read_pending_q[READ_LATENCY-1] || bypass;
    assign stage_in   = read_pending_q[READ_LATENCY-1] ? ram_rdata : in_data;
  end else begin : g_stage_only
    assign stage_push = push;
    assign stage_in   = in_data;
  end

  // Fill the output stage
  always_comb begin
    logic [HEAD_W:0] sum;

    sum = {1'b0, stage_head_q} + (HEAD_W + 1)'(stage_count_q);
    stage_tail = (sum > {1'b0, HEAD_LAST}) ? HEAD_W'(sum - (HEAD_W + 1)'(STAGE_DEPTH)) : HEAD_W'(sum);
  end

  always_ff @(posedge clk) begin
    if (stage_push) begin
      stage_q[stage_tail] <= stage_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_head_q <= '0;
    end else if (clear) begin
      stage_head_q <= '0;
    end else if (pop) begin
      stage_head_q <= (stage_head_q == HEAD_LAST) ? '0 : stage_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else if (clear) begin
      stage_count_q <= '0;
    end else if (stage_push != pop) begin
      stage_count_q <= stage_push ? stage_count_q + 1'b1 : stage_count_q - 1'b1;
    end
  end

  assign out_valid  = stage_count_q != '0;
  assign out_data   = stage_q[stage_head_q];

  // Count the entries, in_ready stays low in reset and one cycle after it
  assign level_next = level_q + LEVEL_WIDTH'(push) - LEVEL_WIDTH'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      in_ready_q <= 1'b0;
    end else if (clear) begin
      level_q <= '0;
      in_ready_q <= 1'b1;
    end else if (push || pop || !in_ready_q) begin
      level_q <= level_next;
      in_ready_q <= level_next != LEVEL_WIDTH'(DEPTH);
    end
  end

  assign in_ready = in_ready_q;
  assign level = level_q;

endmodule
