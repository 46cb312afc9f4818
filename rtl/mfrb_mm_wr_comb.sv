// Write combiner for one client

module mfrb_mm_wr_comb
  import mfrb_pkg::*;
#(
  parameter int unsigned BURST_W    = 4,
  parameter int unsigned DATA_DEPTH = 32,
  parameter int unsigned DESC_DEPTH = 8,
  parameter int unsigned IDLE_CLOSE = 8
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    halt,
  input  logic                                    beat_valid,
  input  mm_wr_beat_t                             beat,
  input  logic                                    beat_fill,
  output logic                                    beat_ready,
  output logic                                    desc_valid,
  output logic        [           MEM_ADDR_W-1:0] desc_addr,
  output logic        [              BURST_W-1:0] desc_len,
  output logic                                    desc_mark,
  output logic                                    desc_fill,
  input  logic                                    desc_take,
  output logic                                    data_valid,
  output logic        [AXI_DATA_W+AXI_STRB_W-1:0] data,
  input  logic                                    data_take,
  output logic                                    busy
);

  localparam int unsigned OFFSET_W = $clog2(MEM_PAGE_BEATS);
  localparam int unsigned COUNT_W = BURST_W + 1;
  localparam int unsigned IDLE_W = $clog2(IDLE_CLOSE + 1);
  localparam int unsigned DATA_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned DATA_LEVEL_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned QUEUE_DEPTH = DESC_DEPTH - HEAD_DEPTH;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam logic [HEAD_COUNT_W-1:0] HEAD_FULL = HEAD_COUNT_W'(HEAD_DEPTH);
  localparam logic [HEAD_COUNT_W-1:0] HEAD_ONE = HEAD_COUNT_W'(1);
  localparam int unsigned PORT_DEPTH = 2;
  localparam int unsigned PORT_LEVEL_W = $clog2(PORT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(MEM_MAX_BURST);
  localparam logic [OFFSET_W-1:0] PAGE_END = '1;
  localparam logic [IDLE_W-1:0] IDLE_LIMIT = IDLE_W'(IDLE_CLOSE);

  typedef struct packed {
    mm_wr_beat_t beat;
    logic        fill;
  } port_entry_t;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]    len;
    logic                  mark;
    logic                  fill;
  } desc_t;

  logic                            port_valid;
  port_entry_t                     port_out;
  mm_wr_beat_t                     port_beat;
  logic                            port_fill;
  logic        [ PORT_LEVEL_W-1:0] port_level;
  logic                            port_full;
  logic                            port_empty;
  logic                            data_in_ready;
  logic        [ DATA_LEVEL_W-1:0] data_level;
  logic                            data_full;
  logic                            data_empty;
  logic                            desc_in_ready;
  desc_t                           desc_in;
  logic                            queue_valid;
  desc_t                           queue_out;
  logic                            queue_pop;
  logic        [QUEUE_LEVEL_W-1:0] queue_level;
  logic                            queue_full;
  logic                            queue_empty;
  logic                            head_write;
  logic        [   HEAD_DEPTH-1:0] head_load;
  desc_t                           desc_out;
  logic                            accept;
  logic                            force_close;
  logic                            joinable;
  logic                            close;
  logic                            beat_closes;
  logic        [      COUNT_W-1:0] count_next;

  logic                            open_q;
  logic        [   MEM_ADDR_W-1:0] start_q;
  logic        [   MEM_ADDR_W-1:0] expect_q;
  logic        [      COUNT_W-1:0] count_q;
  logic                            full_q;
  logic                            mark_q;
  logic                            fill_q;
  logic        [       IDLE_W-1:0] idle_q;
  desc_t       [   HEAD_DEPTH-1:0] head_q;
  logic                            head_read_q;
  logic        [ HEAD_COUNT_W-1:0] head_count_q;
  logic                            head_valid_q;

  // Check the queue depth
  if (DESC_DEPTH <= HEAD_DEPTH) begin : g_depth_check
    $error("mfrb_mm_wr_comb needs more burst queue entries than head registers");
  end

  // Register the client beat
  // The data buffer sits on RAM macros, and a port valid would otherwise reach
  // their write enables through the whole combining decision.
  mfrb_fifo #(
    .WIDTH($bits(port_entry_t)),
    .DEPTH(PORT_DEPTH)
  ) u_port (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat_valid),
    .in_ready (beat_ready),
    .in_data  ({beat, beat_fill}),
    .out_valid(port_valid),
    .out_ready(accept),
    .out_data (port_out),
    .level    (port_level),
    .full     (port_full),
    .empty    (port_empty)
  );

  assign port_beat = port_out.beat;
  assign port_fill = port_out.fill;

  // Take a beat when both queues have room, also under halt, because a client
  // cannot withdraw a beat it has raised
  assign accept = port_valid && data_in_ready && desc_in_ready;

  // Close the open burst when it is complete, has waited too long or a halt
  // comes, or when the new beat does not follow it or changes between live
  // and gap-fill data
  assign force_close = open_q && (full_q || (idle_q == IDLE_LIMIT) || halt);
  assign joinable = open_q && !force_close && (port_beat.addr == expect_q) && (port_fill == fill_q);
  assign close = open_q && desc_in_ready && (force_close || (accept && !joinable));

  // Mark the burst complete on a marked beat, 16 beats or the page end
  assign count_next = joinable ? count_q + 1'b1 : COUNT_W'(1);
  assign beat_closes = port_beat.mark || (count_next == FULL_COUNT)
      || (port_beat.addr[OFFSET_W-1:0] == PAGE_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (accept || close) begin
      open_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      expect_q <= port_beat.addr + 1'b1;
      count_q  <= count_next;
      full_q   <= beat_closes;
      mark_q   <= port_beat.mark;
      fill_q   <= port_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !joinable) begin
      start_q <= port_beat.addr;
    end
  end

  // Count the cycles without a beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (accept || (open_q && (idle_q != IDLE_LIMIT))) begin
      idle_q <= accept ? '0 : idle_q + 1'b1;
    end
  end

  // Queue the beats
  mfrb_fifo_ram #(
    .WIDTH(DATA_W),
    .DEPTH(DATA_DEPTH)
  ) u_data (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (accept),
    .in_ready (data_in_ready),
    .in_data  ({port_beat.data, port_beat.strb}),
    .out_valid(data_valid),
    .out_ready(data_take),
    .out_data (data),
    .level    (data_level),
    .full     (data_full),
    .empty    (data_empty)
  );

  // Queue the closed bursts
  assign desc_in.addr = start_q;
  assign desc_in.len  = BURST_W'(count_q - 1'b1);
  assign desc_in.mark = mark_q;
  assign desc_in.fill = fill_q;

  mfrb_fifo #(
    .WIDTH($bits(desc_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_desc (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (close),
    .in_ready (desc_in_ready),
    .in_data  (desc_in),
    .out_valid(queue_valid),
    .out_ready(queue_pop),
    .out_data (queue_out),
    .level    (queue_level),
    .full     (queue_full),
    .empty    (queue_empty)
  );

  // Move the oldest bursts into two head registers. The move is decided from
  // registered state only, so the arbiter's grant, which depends on the head,
  // changes no more than the head pointer and count in the same cycle.
  assign queue_pop  = queue_valid && (head_count_q != HEAD_FULL);

  assign head_write = head_read_q ^ head_count_q[0];

  for (genvar slot = 0; slot < HEAD_DEPTH; slot++) begin : g_head
    assign head_load[slot] = queue_pop && (head_write == 1'(slot));

    always_ff @(posedge clk) begin
      if (head_load[slot]) begin
        head_q[slot] <= queue_out;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read_q <= 1'b0;
    end else if (desc_take) begin
      head_read_q <= !head_read_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
      head_valid_q <= 1'b0;
    end else if (queue_pop != desc_take) begin
      head_count_q <= queue_pop ? head_count_q + 1'b1 : head_count_q - 1'b1;
      head_valid_q <= queue_pop || (head_count_q != HEAD_ONE);
    end
  end

  assign desc_out = head_q[head_read_q];
  assign desc_valid = head_valid_q;
  assign desc_addr = desc_out.addr;
  assign desc_len = desc_out.len;
  assign desc_mark = desc_out.mark;
  assign desc_fill = desc_out.fill;

  assign busy = !port_empty || open_q || !data_empty || !queue_empty || head_valid_q;

  logic unused_status;
  assign unused_status = port_full ^ data_full ^ queue_full ^ (^port_level) ^ (^data_level) ^
      (^queue_level);

endmodule
