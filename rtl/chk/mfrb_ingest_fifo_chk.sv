// Ingest FIFO checker

module mfrb_ingest_fifo_chk #(
  parameter  int unsigned WIDTH           = 130,
  parameter  int unsigned DEPTH           = 512,
  parameter  int unsigned STAGE_DEPTH     = 3,
  localparam int unsigned LEVEL_WIDTH     = $clog2(DEPTH + 1),
  localparam int unsigned STAGE_PTR_WIDTH = $clog2(STAGE_DEPTH + 1)
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear,
  input logic                       wr_valid,
  input logic                       wr_commit,
  input logic                       wr_rollback,
  input logic                       rd_valid,
  input logic                       rd_ready,
  input logic [          WIDTH-1:0] rd_data,
  input logic [    LEVEL_WIDTH-1:0] level,
  input logic [STAGE_PTR_WIDTH-1:0] stage_count_q,
  input logic [STAGE_PTR_WIDTH-1:0] read_count_q
);

  // Quiet output in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !rd_valid);

  // Roll back only a packet that has ended, without a write or commit
  a_rollback_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rollback |-> !wr_valid && !wr_commit);

  // Keep the level within the depth
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH);

  // Claim no more stage entries than there are
  a_stage_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stage_count_q) + 32'(read_count_q) <= STAGE_DEPTH);

  // Hold an offered item until it is taken or cleared
  a_item_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready && !clear |=> rd_valid && $stable(
      rd_data
  ));

  // Offer an item only for an entry that the level counts
  a_item_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> level != '0);

endmodule
