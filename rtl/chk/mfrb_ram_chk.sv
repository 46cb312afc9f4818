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

  // The shadow starts with no word written and the read pipe empty, so no
  // check relies on an initial value. The shadow keeps its words across a
  // design reset, as the RAM does, and words never written are not checked.
  // The shadow spans every address that the port can carry, so a write out
  // of range is also kept and checked when it is read back.

  localparam int unsigned SHADOW_DEPTH = 2 ** ADDR_WIDTH;

  typedef struct packed {
    logic             valid;
    logic             known;
    logic [WIDTH-1:0] data;
  } expect_t;

  logic        [WIDTH-1:0] shadow_mem    [SHADOW_DEPTH];
  logic                    shadow_written[SHADOW_DEPTH];
  expect_t                 expect_pipe   [READ_LATENCY];
  int unsigned             expect_count;
  logic                    check_valid;
  expect_t                 check_word;
  logic                    edge_seen;

  // Skip the first edge
  // Logic whose reset is low from power-up has no reset edge in simulation
  // and may drive random requests until the first clock.
  initial edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Clear the written flags and the pipe fill
  initial begin
    expect_count = 0;
    for (int unsigned address = 0; address < SHADOW_DEPTH; address++) begin
      shadow_written[address] = 1'b0;
    end
  end

  // Shift one entry per edge through READ_LATENCY stages, sample the old
  // word on a read, then apply the write. A RAM that takes its writes from
  // registers of its user applies the write first.
  always @(posedge clk) begin
    for (int unsigned stage = 1; stage < READ_LATENCY; stage++) begin
      expect_pipe[stage-1] = expect_pipe[stage];
    end
    if (WRITE_FIRST && we) begin
      shadow_mem[waddr]     = wdata;
      shadow_written[waddr] = 1'b1;
    end
    if (re && shadow_written[raddr]) begin
      expect_pipe[READ_LATENCY-1] = {2'b11, shadow_mem[raddr]};
    end else begin
      expect_pipe[READ_LATENCY-1] = {re, 1'b0, WIDTH'(0)};
    end
    if (!WRITE_FIRST && we) begin
      shadow_mem[waddr]     = wdata;
      shadow_written[waddr] = 1'b1;
    end
    if (expect_count < READ_LATENCY) begin
      expect_count = expect_count + 1;
    end
  end

  // Compare the read word outside the property
  // The simulator copies every variable that a property reads on each
  // evaluation, so the property reads one-bit results, kept public so that
  // the comparison is not folded back into it.
  logic check_known  /* verilator public_flat_rd */;
  logic check_match  /* verilator public_flat_rd */;

  always_comb begin
    check_valid = expect_count == READ_LATENCY && expect_pipe[0].valid;
    check_word  = check_valid ? expect_pipe[0] : '0;
    check_known = check_word.known;
    check_match = rdata == check_word.data;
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
  assert property (@(posedge clk) check_valid && check_known |-> check_match);

  // Cover a collision
  c_collision :
  cover property (@(posedge clk) re && we && raddr == waddr);

endmodule
