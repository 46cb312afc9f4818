// Flop FIFO with registered outputs

module mfrb_fifo #(
  parameter  int unsigned WIDTH       = 8,
  parameter  int unsigned DEPTH       = 4,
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

  // The oldest entry sits in the head register and the rest in a ring of
  // DEPTH-1 entries, so out_data comes straight from a flop.

  localparam int unsigned RING_DEPTH = DEPTH - 1;
  localparam int unsigned RING_PTR_WIDTH = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_FULL = LEVEL_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic                   head_free;
  logic                   ring_empty;
  logic                   head_load;
  logic                   ring_write;
  logic                   ring_read;
  logic [      WIDTH-1:0] ring_data;
  logic [LEVEL_WIDTH-1:0] level_next;
  logic                   status_enable;

  logic                   head_valid_q;
  logic [      WIDTH-1:0] head_data_q;
  logic [LEVEL_WIDTH-1:0] level_q;
  logic                   full_q;
  logic                   empty_q;
  logic                   in_ready_q;

  // Check the depth
  if (DEPTH < 1) begin : g_depth_check
    $error("mfrb_fifo needs a depth of at least one");
  end

  // Decode the handshakes
  assign push = in_valid && in_ready_q;
  assign pop = head_valid_q && out_ready;

  // Route the push to the head or the ring
  assign head_free = !head_valid_q || pop;
  assign head_load = head_free && (push || !ring_empty);
  assign ring_read = head_free && !ring_empty;
  assign ring_write = push && !(head_free && ring_empty);

  // Hold the oldest entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= push || !ring_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_data_q <= ring_empty ? in_data : ring_data;
    end
  end

  if (RING_DEPTH > 0) begin : g_ring
    localparam logic [RING_PTR_WIDTH-1:0] RING_LAST = RING_PTR_WIDTH'(RING_DEPTH - 1);
    localparam logic [LEVEL_WIDTH-1:0] LEVEL_ONE = LEVEL_WIDTH'(1);

    logic [         WIDTH-1:0] ring_mem    [RING_DEPTH];
    logic [RING_PTR_WIDTH-1:0] write_ptr_q;
    logic [RING_PTR_WIDTH-1:0] read_ptr_q;

    // Advance the ring pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
      end else if (ring_write) begin
        write_ptr_q <= (write_ptr_q == RING_LAST) ? '0 : write_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (ring_read) begin
        read_ptr_q <= (read_ptr_q == RING_LAST) ? '0 : read_ptr_q + 1'b1;
      end
    end

    // Store the entries behind the head
    always_ff @(posedge clk) begin
      if (ring_write) begin
        ring_mem[write_ptr_q] <= in_data;
      end
    end

    assign ring_data  = ring_mem[read_ptr_q];
    assign ring_empty = level_q <= LEVEL_ONE;
  end else begin : g_no_ring
    logic ring_unused;

    // Leave the ring out of a one-entry FIFO
    assign ring_data   = '0;
    assign ring_empty  = 1'b1;
    assign ring_unused = ring_write || ring_read;
  end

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
  assign out_valid = head_valid_q;
  assign out_data = head_data_q;
  assign level = level_q;
  assign full = full_q;
  assign empty = empty_q;

endmodule
