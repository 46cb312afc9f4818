// Read ID allocator and tracker

module mfrb_mm_rd_tracker #(
  parameter  int unsigned NUM_IDS = 64,
  localparam int unsigned ID_W    = $clog2(NUM_IDS),
  localparam int unsigned COUNT_W = $clog2(NUM_IDS + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  output logic               alloc_valid,
  output logic [   ID_W-1:0] alloc_id,
  input  logic               alloc_take,
  input  logic               free_valid,
  input  logic [   ID_W-1:0] free_id,
  input  logic [   ID_W-1:0] resp_id,
  output logic               resp_known,
  output logic [NUM_IDS-1:0] in_use,
  output logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] FRESH_DONE = COUNT_W'(NUM_IDS);

  logic               fresh_left;
  logic               alloc;
  logic               list_pop;
  logic               list_valid;
  logic [   ID_W-1:0] list_id;
  logic               list_in_ready;
  logic [COUNT_W-1:0] list_level;
  logic               list_full;
  logic               list_empty;

  logic [COUNT_W-1:0] fresh_q;
  logic [NUM_IDS-1:0] in_use_q;
  logic [COUNT_W-1:0] count_q;

  // Hand out IDs from a counter until each has been used once, then from the
  // free list. Every ID is free after reset without a fill phase.
  assign fresh_left = fresh_q != FRESH_DONE;
  assign alloc_valid = fresh_left || list_valid;
  assign alloc_id = fresh_left ? fresh_q[ID_W-1:0] : list_id;
  assign alloc = alloc_take && alloc_valid;
  assign list_pop = alloc && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (alloc && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Queue the returned IDs
  mfrb_fifo #(
    .WIDTH(ID_W),
    .DEPTH(NUM_IDS)
  ) u_free_list (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (free_valid),
    .in_ready (list_in_ready),
    .in_data  (free_id),
    .out_valid(list_valid),
    .out_ready(list_pop),
    .out_data (list_id),
    .level    (list_level),
    .full     (list_full),
    .empty    (list_empty)
  );

  // Mark the IDs in use
  for (genvar i = 0; i < NUM_IDS; i++) begin : g_in_use
    logic set;
    logic clear;

    assign set   = alloc && (alloc_id == ID_W'(i));
    assign clear = free_valid && (free_id == ID_W'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_use_q[i] <= 1'b0;
      end else if (set || clear) begin
        in_use_q[i] <= set;
      end
    end
  end

  // Count the reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (alloc != free_valid) begin
      count_q <= alloc ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign resp_known = in_use_q[resp_id];
  assign in_use = in_use_q;
  assign count = count_q;

  logic unused_list_status;
  assign unused_list_status = list_in_ready ^ list_full ^ list_empty ^ (^list_level);

endmodule
