// Read ID progress proof

module mfrb_mm_rd_progress_formal #(
  parameter  int unsigned NUM_IDS      = 4,
  parameter  int unsigned RETURN_BOUND = 6,
  parameter  int unsigned WAIT_BOUND   = RETURN_BOUND + 1,
  localparam int unsigned ID_W         = $clog2(NUM_IDS),
  localparam int unsigned COUNT_W      = $clog2(NUM_IDS + 1),
  localparam int unsigned AGE_W        = $clog2(WAIT_BOUND + 2)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            request,
  input logic            free_valid,
  input logic [ID_W-1:0] free_id
);

  logic                          alloc_valid;
  logic [   ID_W-1:0]            alloc_id;
  logic                          resp_known;
  logic [NUM_IDS-1:0]            in_use;
  logic [COUNT_W-1:0]            count;
  logic                          alloc;

  logic                          started_q;
  logic [NUM_IDS-1:0]            open_q;
  logic [NUM_IDS-1:0][AGE_W-1:0] age_q;
  logic [  AGE_W-1:0]            wait_q;

  // An arbiter grants only when an ID is offered
  assign alloc = request && alloc_valid;

  mfrb_mm_rd_tracker #(
    .NUM_IDS(NUM_IDS)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_id   (alloc_id),
    .alloc_take (alloc),
    .free_valid (free_valid),
    .free_id    (free_id),
    .resp_id    (free_id),
    .resp_known (resp_known),
    .in_use     (in_use),
    .count      (count)
  );

  // Start in reset
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Age every ID from its grant to its free
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[id] <= 1'b0;
        age_q[id]  <= '0;
      end else if (alloc && (alloc_id == ID_W'(id))) begin
        open_q[id] <= 1'b1;
        age_q[id]  <= '0;
      end else if (free_valid && (free_id == ID_W'(id))) begin
        open_q[id] <= 1'b0;
      end else if (open_q[id]) begin
        age_q[id] <= age_q[id] + 1'b1;
      end
    end

    // The memory and the reorder buffer return every read within the bound
    always_comb begin
      if (rst_n && open_q[id] && (age_q[id] == AGE_W'(RETURN_BOUND - 1))) begin
        assume (free_valid && (free_id == ID_W'(id)));
      end
    end
  end

  // Free only IDs in use
  always_comb begin
    if (rst_n && free_valid) begin
      assume (open_q[free_id]);
    end
  end

  // Count the cycles without an offered ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (alloc_valid) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // A burst waiting for an ID gets one within the bound
  a_id_wait :
  assert property (@(posedge clk) !rst_n || alloc_valid || (wait_q < AGE_W'(WAIT_BOUND)));

  // Reach the longest wait. With one grant a cycle the oldest of the IDs in use
  // was granted NUM_IDS - 1 cycles before the newest, so the wait falls short
  // of the proved bound by that much.
  c_longest_wait :
  cover property (@(posedge clk) rst_n && !alloc_valid && (wait_q == AGE_W'(RETURN_BOUND - NUM_IDS)));

  logic unused_status;
  assign unused_status = resp_known ^ (^in_use) ^ (^count);

endmodule
