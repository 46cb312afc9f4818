// Read tracker proof harness

module mfrb_mm_rd_tracker_formal #(
  parameter  int unsigned NUM_IDS = 4,
  localparam int unsigned ID_W    = $clog2(NUM_IDS),
  localparam int unsigned COUNT_W = $clog2(NUM_IDS + 1)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            alloc_take,
  input logic            free_valid,
  input logic [ID_W-1:0] free_id,
  input logic            resp_valid,
  input logic [ID_W-1:0] resp_id
);

  logic               alloc_valid;
  logic [   ID_W-1:0] alloc_id;
  logic               resp_known;
  logic [NUM_IDS-1:0] in_use;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] in_use_count;
  logic               alloc;

  logic [NUM_IDS-1:0] issued_q;

  mfrb_mm_rd_tracker #(
    .NUM_IDS(NUM_IDS)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_id   (alloc_id),
    .alloc_take (alloc_take),
    .free_valid (free_valid),
    .free_id    (free_id),
    .resp_id    (resp_id),
    .resp_known (resp_known),
    .in_use     (in_use),
    .count      (count)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Keep the reference set of IDs handed out and not yet freed
  assign alloc = alloc_take && alloc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (alloc || free_valid) begin
      if (free_valid) begin
        issued_q[free_id] <= 1'b0;
      end
      if (alloc) begin
        issued_q[alloc_id] <= 1'b1;
      end
    end
  end

  // Free and answer only IDs that were handed out
  always_comb begin
    if (rst_n && free_valid) begin
      assume (issued_q[free_id]);
    end
    if (rst_n && resp_valid) begin
      assume (issued_q[resp_id]);
    end
  end

  // Count the IDs in use
  always_comb begin
    in_use_count = '0;
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      in_use_count = in_use_count + COUNT_W'(in_use[i]);
    end
  end

  // Check the tracker against the reference
  always_comb begin
    if (rst_n) begin
      assert (!(alloc_valid && issued_q[alloc_id]));
      assert (in_use == issued_q);
      assert (count == in_use_count);
      assert (!(resp_valid && !resp_known));
      assert (alloc_valid || (count == COUNT_W'(NUM_IDS)));
    end
  end

endmodule
