// RAM FIFO with a search clear

module mfrb_cq_fifo #(
  parameter  int unsigned WIDTH       = 8,
  parameter  int unsigned DEPTH       = 16,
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

  // Every entry passes through the RAM and a three-entry flop stage. The RAM
  // read is decided on registered state only, and three stage entries keep a
  // pop in every cycle going across the one-cycle read latency.

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_PTR_W = 2;
  localparam int unsigned STAGE_COUNT_W = 2;
  localparam logic [ADDR_WIDTH-1:0] ADDR_LAST = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [STAGE_PTR_W-1:0] STAGE_LAST = STAGE_PTR_W'(STAGE_DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_FULL = LEVEL_WIDTH'(DEPTH);

  logic                     push;
  logic                     pop;
  logic                     ram_read;
  logic [        WIDTH-1:0] ram_rdata;
  logic [STAGE_COUNT_W-1:0] stage_claimed;
  logic [  LEVEL_WIDTH-1:0] level_next;

  logic [   ADDR_WIDTH-1:0] write_ptr_q;
  logic [   ADDR_WIDTH-1:0] read_ptr_q;
  logic [  LEVEL_WIDTH-1:0] ram_count_q;
  logic                     pending_q;
  logic [        WIDTH-1:0] stage_data_q  [STAGE_DEPTH];
  logic [  STAGE_PTR_W-1:0] stage_write_q;
  logic [  STAGE_PTR_W-1:0] stage_read_q;
  logic [STAGE_COUNT_W-1:0] stage_count_q;
  logic [  LEVEL_WIDTH-1:0] level_q;
  logic                     in_ready_q;

  // Decode the handshakes
  assign push = in_valid && in_ready_q;
  assign pop = out_valid && out_ready;

  // Read the RAM while the stage has room for the word
  assign stage_claimed = stage_count_q + STAGE_COUNT_W'(pending_q);
  assign ram_read = (ram_count_q != '0) && (stage_claimed != STAGE_COUNT_W'(STAGE_DEPTH));

  mfrb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk  (clk),
    .re   (ram_read),
    .raddr(read_ptr_q),
    .rdata(ram_rdata),
    .we   (push),
    .waddr(write_ptr_q),
    .wdata(in_data)
  );

  // Advance the RAM pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (clear || push) begin
      write_ptr_q <= (clear || (write_ptr_q == ADDR_LAST)) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (clear || ram_read) begin
      read_ptr_q <= (clear || (read_ptr_q == ADDR_LAST)) ? '0 : read_ptr_q + 1'b1;
    end
  end

  // Count the words in the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (clear || (push != ram_read)) begin
      if (clear) begin
        ram_count_q <= '0;
      end else begin
        ram_count_q <= push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (clear || ram_read || pending_q) begin
      pending_q <= ram_read && !clear;
    end
  end

  // Take the read word into the stage
  always_ff @(posedge clk) begin
    if (pending_q) begin
      stage_data_q[stage_write_q] <= ram_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write_q <= '0;
    end else if (clear || pending_q) begin
      stage_write_q <= (clear || (stage_write_q == STAGE_LAST)) ? '0 : stage_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_read_q <= '0;
    end else if (clear || pop) begin
      stage_read_q <= (clear || (stage_read_q == STAGE_LAST)) ? '0 : stage_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else if (clear || (pending_q != pop)) begin
      if (clear) begin
        stage_count_q <= '0;
      end else begin
        stage_count_q <= pending_q ? stage_count_q + 1'b1 : stage_count_q - 1'b1;
      end
    end
  end

  // Count every entry and hold ready low when full
  assign level_next = level_q + LEVEL_WIDTH'(push) - LEVEL_WIDTH'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      in_ready_q <= 1'b0;
    end else if (clear || push || pop || !in_ready_q) begin
      level_q <= clear ? '0 : level_next;
      in_ready_q <= clear || (level_next != LEVEL_FULL);
    end
  end

  assign in_ready = in_ready_q;
  assign out_valid = stage_count_q != '0;
  assign out_data = stage_data_q[stage_read_q];
  assign level = level_q;

endmodule
