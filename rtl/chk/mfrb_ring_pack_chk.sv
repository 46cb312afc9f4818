// Ring packer checker

module mfrb_ring_pack_chk
  import mfrb_pkg::*;
#(
  parameter  int unsigned BUFFER_DEPTH   = 2,
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_DEPTH + 1)
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   ctrl_all_clear,
  input logic                                   wr_pack_drop,
  input logic                                   dec_rw_valid,
  input dec_beat_t                              dec_rw_beat,
  input logic                                   rw_dec_ready,
  input logic      [  NUM_BEAMS-1:0][GAP_W-1:0] trk_pack_gap_room,
  input logic      [  NUM_BEAMS-1:0]            trk_pack_queued,
  input logic      [  NUM_BEAMS-1:0]            trk_pack_hold,
  input logic                                   gapq_pack_room,
  input logic                                   pack_trk_resync,
  input logic                                   pack_trk_live,
  input logic                                   pack_trk_gap,
  input logic                                   pack_trk_queue,
  input logic      [     BEAM_W-1:0]            pack_trk_beam,
  input logic      [      SEQ_W-1:0]            pack_trk_seq,
  input logic      [      GAP_W-1:0]            pack_trk_count,
  input logic                                   pack_iss_valid,
  input logic                                   iss_pack_pop,
  input logic                                   buffer_valid,
  input logic                                   buffer_ready,
  input logic      [BUFFER_LEVEL_W-1:0]         buffer_level,
  input logic                                   buffer_empty,
  input logic                                   pack_wr_buffered,
  input logic                                   in_gap,
  input logic                                   in_spectrum,
  input fe_desc_t                               in_desc
);

  localparam logic [BUFFER_LEVEL_W-1:0] LEVEL_FULL = BUFFER_LEVEL_W'(BUFFER_DEPTH);
  localparam int unsigned WORD_BEATS = MEM_BEAT_BYTES / FE_LANES;
  localparam int unsigned COUNT_W = 32;

  typedef struct packed {
    logic      is_desc;
    fe_desc_t  desc;
  } held_beat_t;

  held_beat_t             held          [$];
  logic                   head_valid;
  logic                   head_gap;
  logic                   head_spectrum;
  logic                   head_pop;
  logic                   head_take;
  logic                   gap_needs_queue;
  logic                   items_settling;
  logic [    COUNT_W-1:0] held_count_q;
  held_beat_t             head;
  logic [    COUNT_W-1:0] lane_q;
  logic [    COUNT_W-1:0] words_q;
  logic                   settle_q;
  logic                   gap_taken_q;
  logic                   queue_expected_q;
  held_beat_t             taken_q;

  // Follow the input buffer from the decimator handshake. The search clear
  // leaves the buffer alone, so only the hard reset empties the copy.
  assign head_valid = held_count_q != '0;
  assign head_gap = head_valid && head.is_desc && (head.desc.kind == FE_GAP);
  assign head_spectrum = head_valid && head.is_desc && (head.desc.kind == FE_SPECTRUM);
  assign head_pop = head_valid && buffer_ready;
  assign head_take = head_pop && !wr_pack_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    held_beat_t arrived;

    if (!rst_n) begin
      held.delete();
      held_count_q <= '0;
      head <= '0;
    end else begin
      if (head_pop && (held.size() != 0)) begin
        void'(held.pop_front());
      end
      if (dec_rw_valid && rw_dec_ready) begin
        arrived.is_desc = dec_rw_beat.is_desc;
        arrived.desc = dec_rw_beat.desc;
        arrived.desc.flags = '0;
        held.push_back(arrived);
      end
      held_count_q <= COUNT_W'(held.size());
      head <= (held.size() != 0) ? held[0] : '0;
    end
  end

  // Count the memory words of earlier spectra that have not left the packer.
  // Four channels a beat are gathered into a word, and the sample FIFO also
  // keeps its words across a search clear.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [COUNT_W-1:0] lane;
    logic [COUNT_W-1:0] words;

    if (!rst_n) begin
      lane_q  <= '0;
      words_q <= '0;
    end else begin
      lane  = ctrl_all_clear ? '0 : lane_q;
      words = words_q;
      if (!ctrl_all_clear && head_take) begin
        if (head.is_desc) begin
          lane = '0;
        end else if (lane == COUNT_W'(WORD_BEATS - 1)) begin
          lane  = '0;
          words = words + 1'b1;
        end else begin
          lane = lane + 1'b1;
        end
      end
      if (pack_iss_valid && (iss_pack_pop || wr_pack_drop)) begin
        words = words - 1'b1;
      end
      lane_q  <= lane;
      words_q <= words;
    end
  end

  // Note the cycle after an item reaches the trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= pack_trk_resync || pack_trk_live || pack_trk_gap;
    end
  end

  assign items_settling = pack_trk_resync || pack_trk_live || pack_trk_gap || settle_q;

  // A gap needs the queue when it exceeds the room of its beam or the beam
  // already has gaps there
  assign gap_needs_queue = (head.desc.count > trk_pack_gap_room[head.desc.beam]) ||
                           trk_pack_queued[head.desc.beam];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_taken_q <= 1'b0;
      queue_expected_q <= 1'b0;
      taken_q <= '0;
    end else begin
      gap_taken_q <= !ctrl_all_clear && head_take && head_gap;
      queue_expected_q <= gap_needs_queue;
      taken_q <= head;
    end
  end

  // The buffer holds the beats in the order they arrived
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_valid == head_valid) && (in_gap == head_gap) && (in_spectrum == head_spectrum) &&
      (!head.is_desc || !head_valid || ((in_desc.beam == head.desc.beam) &&
        (in_desc.seq == head.desc.seq) && (in_desc.count == head.desc.count))));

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

  // A gap is held only while the overflow queue it needs is full, words of
  // earlier spectra are still in the packer or the trackers' room has not
  // yet seen the last item
  a_gap_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    head_gap && !wr_pack_drop && !buffer_ready |->
      (gap_needs_queue && !gapq_pack_room) || (words_q != '0) || items_settling);

  // A taken gap goes to the queue exactly when it needs it, with its own
  // beam, first sample and size
  a_gap_queued :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    gap_taken_q |-> pack_trk_gap && (pack_trk_queue == queue_expected_q) &&
      (pack_trk_beam == taken_q.desc.beam) && (pack_trk_seq == taken_q.desc.seq) &&
      (pack_trk_count == taken_q.desc.count));

  // A spectrum waits only for its beam's hold or for the trackers to see the
  // previous item, and never passes a hold
  a_live_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    head_spectrum && !wr_pack_drop && !buffer_ready |->
      trk_pack_hold[head.desc.beam] || items_settling);

  a_live_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_spectrum && !wr_pack_drop && buffer_ready |-> !trk_pack_hold[head.desc.beam]);

  c_live_held :
  cover property (@(posedge clk) disable iff (!rst_n) head_spectrum && trk_pack_hold[head.desc.beam]);

  c_gap_no_room :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_gap && (head.desc.count > trk_pack_gap_room[head.desc.beam]));

  c_gap_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) head_gap && gap_needs_queue && !gapq_pack_room);

  // Both entries used
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_level == LEVEL_FULL);

endmodule
