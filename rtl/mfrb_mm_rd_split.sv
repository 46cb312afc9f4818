// Read request burst splitter

module mfrb_mm_rd_split
  import mfrb_pkg::*;
#(
  parameter int unsigned BURST_W   = 4,
  parameter int unsigned REQ_DEPTH = 2
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        req_valid,
  input  mm_rd_req_t                  req,
  output logic                        req_ready,
  output logic                        burst_valid,
  output logic       [MEM_ADDR_W-1:0] burst_addr,
  output logic       [   BURST_W-1:0] burst_len,
  output logic                        burst_last,
  input  logic                        burst_take,
  output logic                        busy
);

  localparam int unsigned OFFSET_W = $clog2(MEM_PAGE_BEATS);
  localparam int unsigned REMAIN_W = MM_REQ_LEN_W + 1;
  localparam int unsigned LEVEL_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned HIGH_W = MEM_ADDR_W - OFFSET_W;
  localparam logic [REMAIN_W-1:0] MAX_BEATS = REMAIN_W'(MEM_MAX_BURST);
  localparam logic [OFFSET_W:0] PAGE_BEATS = (OFFSET_W + 1)'(MEM_PAGE_BEATS);

  logic                        queue_in_valid;
  logic                        queue_in_ready;
  logic                        queue_valid;
  mm_rd_req_t                  queue_req;
  logic                        queue_pop;
  logic       [   LEVEL_W-1:0] queue_level;
  logic                        queue_full;
  logic                        queue_empty;
  logic       [    OFFSET_W:0] low_next;
  logic       [MEM_ADDR_W-1:0] addr_step;
  logic       [  REMAIN_W-1:0] remain_step;
  logic       [  REMAIN_W-1:0] remain_load;
  logic                        finish;

  logic                        active_q;
  logic       [MEM_ADDR_W-1:0] addr_q;
  logic       [  REMAIN_W-1:0] remain_q;
  logic       [  REMAIN_W-1:0] beats_q;
  logic                        last_q;

  // Size a burst: 16 beats, the rest of the page or the rest of the request
  function automatic logic [REMAIN_W-1:0] burst_beats(logic [OFFSET_W-1:0] low,
                                                      logic [REMAIN_W-1:0] remain);
    logic [  OFFSET_W:0] to_page;
    logic [REMAIN_W-1:0] capped;
    to_page = PAGE_BEATS - {1'b0, low};
    capped  = (REMAIN_W'(to_page) < MAX_BEATS) ? REMAIN_W'(to_page) : MAX_BEATS;
    return (remain < capped) ? remain : capped;
  endfunction

  // Queue the accepted requests; under halt the clients stop by themselves,
  // so a request raised as the halt begins is still taken
  assign queue_in_valid = req_valid;
  assign req_ready = queue_in_ready;

  mfrb_fifo #(
    .WIDTH($bits(mm_rd_req_t)),
    .DEPTH(REQ_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (queue_in_valid),
    .in_ready (queue_in_ready),
    .in_data  (req),
    .out_valid(queue_valid),
    .out_ready(queue_pop),
    .out_data (queue_req),
    .level    (queue_level),
    .full     (queue_full),
    .empty    (queue_empty)
  );

  assign burst_valid = active_q;
  assign burst_addr = addr_q;
  assign burst_len = BURST_W'(beats_q - 1'b1);
  assign burst_last = last_q;

  // Load the next request as the last burst leaves
  assign finish = burst_take && burst_last;
  assign queue_pop = queue_valid && (!active_q || finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!active_q || finish) begin
      active_q <= queue_valid;
    end
  end

  // Step through the request, the page only changes at its end. The next
  // burst is sized from registers before the grant, so that the arbiter sees
  // the length straight from a flop.
  assign low_next = {1'b0, addr_q[OFFSET_W-1:0]} + (OFFSET_W + 1)'(beats_q);
  assign addr_step = {
    addr_q[MEM_ADDR_W-1:OFFSET_W] + HIGH_W'(low_next[OFFSET_W]), low_next[OFFSET_W-1:0]
  };
  assign remain_step = remain_q - beats_q;
  assign remain_load = REMAIN_W'(queue_req.len) + 1'b1;

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      addr_q   <= queue_req.addr;
      remain_q <= remain_load;
      beats_q  <= burst_beats(queue_req.addr[OFFSET_W-1:0], remain_load);
      last_q   <= burst_beats(queue_req.addr[OFFSET_W-1:0], remain_load) == remain_load;
    end else if (burst_take) begin
      addr_q   <= addr_step;
      remain_q <= remain_step;
      beats_q  <= burst_beats(addr_step[OFFSET_W-1:0], remain_step);
      last_q   <= burst_beats(addr_step[OFFSET_W-1:0], remain_step) == remain_step;
    end
  end

  assign busy = active_q || !queue_empty;

  logic unused_queue_status;
  assign unused_queue_status = queue_full ^ (^queue_level);

endmodule
