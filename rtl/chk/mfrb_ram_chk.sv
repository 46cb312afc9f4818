// RAM wrapper checker

module mfrb_ram_chk #(
  parameter  int unsigned DEPTH        = 256,
  parameter  int unsigned WIDTH        = 32,
  parameter  int unsigned READ_LATENCY = 1,
  parameter  bit          WRITE_FIRST  = 1'b0,
  localparam int unsigned ADDR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic                  clk,
  input logic                  re,
  input logic [ADDR_WIDTH-1:0] raddr,
  input logic [     WIDTH-1:0] rdata,
  input logic                  we,
  input logic [ADDR_WIDTH-1:0] waddr,
  input logic [     WIDTH-1:0] wdata
);

  // The shadow and the read queue start empty, so no check relies on an
  // initial value. The shadow keeps its words across a design reset, as the
  // RAM does, and words never written are not checked.

  typedef struct packed {
    logic             valid;
    logic             known;
    logic [WIDTH-1:0] data;
  } expect_t;

  logic    [WIDTH-1:0] shadow_mem  [int unsigned];
  expect_t             expect_queue[$];
  logic                check_valid;
  expect_t             check_word;
  logic                edge_seen;

  // Skip the first edge
  // Logic whose reset is low from power-up has no reset edge in simulation
  // and may drive random requests until the first clock.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Keep one entry per edge for READ_LATENCY edges, sample the old word on a
  // read, then apply the write. A RAM that takes its writes from registers of
  // its user applies the write first.
  always_ff @(posedge clk) begin
    if (expect_queue.size() == READ_LATENCY) begin
      void'(expect_queue.pop_front());
    end
    if (WRITE_FIRST && we) begin
      shadow_mem[int'(waddr)] = wdata;
    end
    if (re && shadow_mem.exists(int'(raddr))) begin
      expect_queue.push_back({2'b11, shadow_mem[int'(raddr)]});
    end else begin
      expect_queue.push_back({re, 1'b0, WIDTH'(0)});
    end
    if (!WRITE_FIRST && we) begin
      shadow_mem[int'(waddr)] = wdata;
    end
  end

  always_comb begin
    check_valid = expect_queue.size() == READ_LATENCY && expect_queue[0].valid;
    check_word  = check_valid ? expect_queue[0] : '0;
  end

  // Known controls
  a_known :
  assert property (@(posedge clk) edge_seen |-> !$isunknown({re, we}));

  // Addresses in range
  a_raddr_range :
  assert property (@(posedge clk) edge_seen && re |-> int'(raddr) < DEPTH);

  a_waddr_range :
  assert property (@(posedge clk) edge_seen && we |-> int'(waddr) < DEPTH);

  // Read data, old word on a collision unless the write comes first
  a_read_data :
  assert property (@(posedge clk) check_valid && check_word.known |-> rdata == check_word.data);

  // Cover a collision
  c_collision :
  cover property (@(posedge clk) re && we && raddr == waddr);

endmodule
