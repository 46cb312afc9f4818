// Read progress checker

module mfrb_mm_rd_progress_chk
  import mfrb_pkg::*;
#(
  parameter int unsigned NUM_IDS = MEM_MAX_READS,
  parameter int unsigned READ_LATENCY_MAX = 160,
  parameter  int unsigned READ_BOUND       = 16 + READ_LATENCY_MAX + NUM_IDS * MEM_MAX_BURST +
      MM_CLIENTS * NUM_IDS * (MEM_MAX_BURST + 1),
  parameter int unsigned WAIT_BOUND = READ_BOUND + 1,
  localparam int unsigned ID_W = $clog2(NUM_IDS),
  localparam int unsigned COUNT_W = $clog2(NUM_IDS + 1),
  localparam int unsigned AGE_W = $clog2(READ_BOUND + 2)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               alloc_valid,
  input logic [   ID_W-1:0] alloc_id,
  input logic               alloc_take,
  input logic               free_valid,
  input logic [   ID_W-1:0] free_id,
  input logic [   ID_W-1:0] resp_id,
  input logic               resp_known,
  input logic [NUM_IDS-1:0] in_use,
  input logic [COUNT_W-1:0] count
);

  logic                                 alloc;
  logic        [NUM_IDS-1:0]            open_q;
  logic        [NUM_IDS-1:0][AGE_W-1:0] age_q;
  logic        [  AGE_W-1:0]            wait_q;
  int unsigned                          longest_read_q;
  int unsigned                          longest_wait_q;

  assign alloc = alloc_take && alloc_valid;

  // Age every read from its grant to the free of its ID
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_age
    logic grant_here;
    logic free_here;

    assign grant_here = alloc && (alloc_id == ID_W'(id));
    assign free_here  = free_valid && (free_id == ID_W'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[id] <= 1'b0;
        age_q[id]  <= '0;
      end else if (grant_here) begin
        open_q[id] <= 1'b1;
        age_q[id]  <= '0;
      end else if (free_here) begin
        open_q[id] <= 1'b0;
      end else if (open_q[id] && (age_q[id] != AGE_W'(READ_BOUND + 1))) begin
        age_q[id] <= age_q[id] + 1'b1;
      end
    end

    // Every accepted read returns within the bound
    a_read_returns :
    assert property (@(posedge clk) disable iff (!rst_n) open_q[id] |-> age_q[id] < AGE_W'(READ_BOUND));
  end

  // Count the cycles without a free ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (alloc_valid) begin
      wait_q <= '0;
    end else if (wait_q != AGE_W'(READ_BOUND + 1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // A burst waiting for an ID gets one within the bound
  a_id_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid |-> wait_q < AGE_W'(WAIT_BOUND));

  // Record the longest read and wait seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_read_q <= 0;
      longest_wait_q <= 0;
    end else begin
      for (int unsigned id = 0; id < NUM_IDS; id++) begin
        if (free_valid && (free_id == ID_W'(id)) && open_q[id] &&
            (int'(age_q[id]) + 1 > longest_read_q)) begin
          longest_read_q <= int'(age_q[id]) + 1;
        end
      end
      if (int'(wait_q) > longest_wait_q) begin
        longest_wait_q <= int'(wait_q);
      end
    end
  end

  final begin
    $display(
        "mfrb_mm_rd_progress_chk: longest read %0d cycles, longest wait for an ID %0d, bound %0d",
        longest_read_q, longest_wait_q, READ_BOUND);
  end

  logic unused_tracker;
  assign unused_tracker = resp_known ^ (^resp_id) ^ (^in_use) ^ (^count);

endmodule

// Bound only where the memory model keeps its latency. The top-level tests
// hold read data on purpose to provoke ring overruns, so this file is left out
// of rtl/chk.f and only the memory manager testbench reads it.
bind mfrb_mm_rd_tracker mfrb_mm_rd_progress_chk #(.NUM_IDS(NUM_IDS)) u_rd_progress_chk (.*);
