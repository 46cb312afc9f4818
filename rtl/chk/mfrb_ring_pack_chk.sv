// Ring packer checker

module mfrb_ring_pack_chk
  import mfrb_pkg::*;
#(
  parameter  int unsigned BUFFER_DEPTH   = 2,
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_DEPTH + 1)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      ctrl_all_clear,
  input logic                      wr_pack_drop,
  input logic                      dec_rw_valid,
  input logic                      rw_dec_ready,
  input logic                      buffer_valid,
  input logic                      buffer_ready,
  input logic [BUFFER_LEVEL_W-1:0] buffer_level,
  input logic                      buffer_empty,
  input logic                      pack_wr_buffered,
  input logic                      in_gap,
  input logic                      in_spectrum,
  input fe_desc_t                  in_desc,
  input logic [     NUM_BEAMS-1:0] trk_pack_hold,
  input logic                      gap_fits,
  input logic                      gap_queue,
  input logic                      gapq_pack_room,
  input logic                      fifo_empty,
  input logic                      event_resync_q,
  input logic                      event_live_q,
  input logic                      event_gap_q,
  input logic                      event_settle_q,
  input logic                      event_queue_q
);

  localparam logic [BUFFER_LEVEL_W-1:0] LEVEL_FULL = BUFFER_LEVEL_W'(BUFFER_DEPTH);

  // Never more than two beats
  a_buffer_level :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_level <= LEVEL_FULL);

  a_buffer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_level == LEVEL_FULL) |-> !rw_dec_ready);

  a_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_buffered == (buffer_level != '0));

  // Drained without a decision while dropping
  a_drop_drain :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pack_drop |-> buffer_ready);

  // Empty at a clear and after it. The clear does not touch the buffer, so
  // no beat may arrive in the clear cycle.
  a_clear_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> buffer_empty && !buffer_valid);

  a_clear_no_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_clear |-> !(dec_rw_valid && rw_dec_ready));

  a_clear_after :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |=> buffer_empty);

  // A gap is held only while the overflow queue it needs is full, earlier
  // items of the pass are still on their way or the trackers' room has not
  // yet seen the last item
  a_gap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_gap && !wr_pack_drop && !buffer_ready |->
      (gap_queue && !gapq_pack_room) || !fifo_empty || event_resync_q || event_live_q ||
      event_gap_q || event_settle_q);

  // A gap that its beam has no room for never reaches the tracker
  a_gap_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_gap && buffer_ready && !wr_pack_drop && !gap_fits |=> event_queue_q);

  // A spectrum waits only for its beam's hold or for the trackers to see the
  // previous item, and never passes a hold
  a_live_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_spectrum && !wr_pack_drop && !buffer_ready |->
      trk_pack_hold[in_desc.beam] || event_resync_q || event_live_q || event_gap_q ||
      event_settle_q);

  a_live_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_spectrum && !wr_pack_drop && buffer_ready |-> !trk_pack_hold[in_desc.beam]);

  c_live_held :
  cover property (@(posedge clk) disable iff (!rst_n) in_spectrum && trk_pack_hold[in_desc.beam]);

  c_gap_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) in_gap && !gap_fits);

  c_gap_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_gap && gap_queue && !gapq_pack_room);

  // Both entries used
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_level == LEVEL_FULL);

endmodule
