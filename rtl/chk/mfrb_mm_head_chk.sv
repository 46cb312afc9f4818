// Burst head register checker

module mfrb_mm_head_chk #(
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               load,
  input logic               take,
  input logic [COUNT_W-1:0] count,
  input logic               valid
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // Count within the registers, valid while any is held
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count != '0));

  // Load only into a free register, take only a held burst
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> (count != FULL));

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid);

  // Count every load and take
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count + COUNT_W'(load) - COUNT_W'(take)
  ));

endmodule

// Bound from this file, which the memory manager testbench reads with the
// other memory manager checkers
bind mfrb_mm_wr_comb mfrb_mm_head_chk #(
  .DEPTH(HEAD_DEPTH)
) u_head_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .load (queue_pop),
  .take (desc_take),
  .count(head_count_q),
  .valid(head_valid_q)
);

bind mfrb_mm_rd_split mfrb_mm_head_chk #(
  .DEPTH(HEAD_DEPTH)
) u_head_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .load (cut),
  .take (burst_take),
  .count(head_count_q),
  .valid(head_valid_q)
);
