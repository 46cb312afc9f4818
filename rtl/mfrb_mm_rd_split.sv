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
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam logic [HEAD_COUNT_W-1:0] HEAD_FULL = HEAD_COUNT_W'(HEAD_DEPTH);
  localparam logic [HEAD_COUNT_W-1:0] HEAD_ONE = HEAD_COUNT_W'(1);

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]    len;
    logic                  last;
  } burst_t;

  logic                          queue_in_valid;
  logic                          queue_in_ready;
  logic                          queue_valid;
  mm_rd_req_t                    queue_req;
  logic                          queue_pop;
  logic       [     LEVEL_W-1:0] queue_level;
  logic                          queue_full;
  logic                          queue_empty;
  logic       [      OFFSET_W:0] low_next;
  logic       [  MEM_ADDR_W-1:0] addr_step;
  logic       [    REMAIN_W-1:0] remain_step;
  logic       [    REMAIN_W-1:0] remain_load;
  logic                          cut;
  logic                          finish;
  burst_t                        cut_burst;
  logic                          head_write;
  logic       [  HEAD_DEPTH-1:0] head_load;
  burst_t                        head_out;

  logic                          active_q;
  logic       [  MEM_ADDR_W-1:0] addr_q;
  logic       [    REMAIN_W-1:0] remain_q;
  logic       [    REMAIN_W-1:0] beats_q;
  logic                          last_q;
  burst_t     [  HEAD_DEPTH-1:0] head_q;
  logic                          head_read_q;
  logic       [HEAD_COUNT_W-1:0] head_count_q;
  logic                          head_valid_q;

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

  // Cut a burst whenever a head register is free, and load the next request as
  // the last burst is cut
  assign cut = active_q && (head_count_q != HEAD_FULL);
  assign finish = cut && last_q;
  assign queue_pop = queue_valid && (!active_q || finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!active_q || finish) begin
      active_q <= queue_valid;
    end
  end

  // Step through the request, the page only changes at its end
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
    end else if (cut) begin
      addr_q   <= addr_step;
      remain_q <= remain_step;
      beats_q  <= burst_beats(addr_step[OFFSET_W-1:0], remain_step);
      last_q   <= burst_beats(addr_step[OFFSET_W-1:0], remain_step) == remain_step;
    end
  end

  // Hold the two oldest bursts for the arbiter. They are filled from
  // registered state only, so a grant changes no more than the head pointer
  // and count in the cycle in which it depends on the head.
  assign cut_burst.addr = addr_q;
  assign cut_burst.len = BURST_W'(beats_q - 1'b1);
  assign cut_burst.last = last_q;
  assign head_write = head_read_q ^ head_count_q[0];

  for (genvar slot = 0; slot < HEAD_DEPTH; slot++) begin : g_head
    assign head_load[slot] = cut && (head_write == 1'(slot));

    always_ff @(posedge clk) begin
      if (head_load[slot]) begin
        head_q[slot] <= cut_burst;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read_q <= 1'b0;
    end else if (burst_take) begin
      head_read_q <= !head_read_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
      head_valid_q <= 1'b0;
    end else if (cut != burst_take) begin
      head_count_q <= cut ? head_count_q + 1'b1 : head_count_q - 1'b1;
      head_valid_q <= cut || (head_count_q != HEAD_ONE);
    end
  end

  assign head_out = head_q[head_read_q];
  assign burst_valid = head_valid_q;
  assign burst_addr = head_out.addr;
  assign burst_len = head_out.len;
  assign burst_last = head_out.last;

  assign busy = active_q || !queue_empty || head_valid_q;

  logic unused_queue_status;
  assign unused_queue_status = queue_full ^ (^queue_level);

endmodule
