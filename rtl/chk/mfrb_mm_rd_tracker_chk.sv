// Read ID tracker checker

module mfrb_mm_rd_tracker_chk #(
  parameter  int unsigned NUM_IDS = 64,
  localparam int unsigned ID_W    = $clog2(NUM_IDS),
  localparam int unsigned COUNT_W = $clog2(NUM_IDS + 1)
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

  logic               alloc;
  logic [COUNT_W-1:0] in_use_count;
  logic [NUM_IDS-1:0] issued_q;

  // Keep the set of IDs handed out and not yet freed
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

  always_comb begin
    in_use_count = '0;
    for (int unsigned index = 0; index < NUM_IDS; index++) begin
      in_use_count = in_use_count + COUNT_W'(in_use[index]);
    end
  end

  // Only IDs in use come back
  a_free_issued :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> issued_q[free_id]);

  // An offered ID is free, and one is offered while any is free
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !issued_q[alloc_id]);

  a_offer_progress :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid || count == COUNT_W'(NUM_IDS));

  // The tracker's set and count match the IDs handed out
  a_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) in_use == issued_q);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == in_use_count);

  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) resp_known == issued_q[resp_id]);

endmodule
