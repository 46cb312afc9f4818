// FDMT input block reader checker

module mfrb_fdmt_reader_chk
  import mfrb_pkg::*;
#(
  parameter int unsigned BUF_BEATS = 256
) (
  input logic clk,
  input logic rst_n,
  input logic ctrl_all_halt,
  input logic ctrl_all_clear,
  input mem_cfg_t ctrl_all_mem_cfg,
  input ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state,
  input logic sch_rd_valid,
  input fdmt_blk_t sch_rd_blk,
  input logic rd_sch_ready,
  input logic rd_mm_rd_valid,
  input mm_rd_req_t rd_mm_rd_req,
  input logic mm_rd_rd_ready,
  input logic mm_rd_rd_valid,
  input mm_rd_data_t mm_rd_rd_data,
  input logic rd_on_valid,
  input fdmt_in_beat_t rd_on_beat,
  input logic on_rd_ready,
  input logic rd_ctrl_idle,
  input logic track_empty,
  input logic r3_valid_q,
  input logic buf_in_ready,
  input logic buf_pop,
  input logic [BEAM_W+PASS_W+SEQ_W-1:0] req_track_q,
  input logic req_valid_q,
  input logic [3:0] req_empty_q,
  input logic rq_form,
  input fdmt_blk_t rq_blk_q,
  input logic [SEQ_W-1:0] rq_seq_q,
  input logic [$clog2(BLOCK_LEN+mfrb_fdmt_tab_pkg::INPUT_OVERLAP+1)-1:0] rq_chunk_q
);

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;
  localparam int unsigned BLOCK_SAMPLES = OVERLAP + BLOCK_LEN;
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam longint unsigned BEATS = longint'(SPEC_BEATS);

  function automatic longint signed pos_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                             logic [PASS_W-1:0] pass);
    return longint'($signed(pass_diff(a, b, pass)));
  endfunction

  logic            [BEAM_W-1:0] req_track_q_beam;
  logic            [PASS_W-1:0] req_track_q_pass;
  logic            [ SEQ_W-1:0] req_track_q_seq;
  logic                         req_fire;
  logic                         out_fire;
  longint unsigned              req_beats;
  longint unsigned              req_samples;
  longint unsigned              ring_depth;
  longint unsigned              ring_low;
  longint unsigned              ring_high;
  ring_state_t                  form_ring;
  longint                       reserved;
  int                           out_beat;
  int                           out_sample;
  logic                         out_open;
  fdmt_blk_t                    out_blk;

  assign {req_track_q_beam, req_track_q_pass, req_track_q_seq} = req_track_q;
  assign req_fire = rd_mm_rd_valid && mm_rd_rd_ready;
  assign out_fire = rd_on_valid && on_rd_ready;

  // Ring of the request
  always_comb begin
    req_beats   = longint'(rd_mm_rd_req.len) + 1;
    req_samples = req_beats / BEATS;
    ring_depth  = (req_track_q_pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
    case (req_track_q_pass)
      PASS_W'(0): ring_low = longint'(ctrl_all_mem_cfg.hist_base) << PAGE_SHIFT;
      PASS_W'(1): ring_low = longint'(ctrl_all_mem_cfg.p1_base) << PAGE_SHIFT;
      default:    ring_low = longint'(ctrl_all_mem_cfg.p2_base) << PAGE_SHIFT;
    endcase
    ring_low  = ring_low + longint'(req_track_q_beam) * ring_depth * SPEC_BEATS;
    ring_high = ring_low + ring_depth * SPEC_BEATS;
    form_ring = rw_all_ring_state[rq_blk_q.beam][rq_blk_q.pass];
  end

  // Count the buffer beats reserved and not yet streamed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      reserved <= 0;
    end else begin
      reserved <= reserved + (req_fire ? longint'(req_beats) : 0) - (buf_pop ? 1 : 0);
    end
  end

  // Follow the framing of the output stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      out_beat <= 0;
      out_sample <= 0;
      out_open <= 1'b0;
      out_blk <= '0;
    end else if (out_fire) begin
      out_open <= !rd_on_beat.last;
      out_blk  <= rd_on_beat.blk;
      if (rd_on_beat.last) begin
        out_beat   <= 0;
        out_sample <= 0;
      end else if (out_beat == SPEC_BEATS - 1) begin
        out_beat   <= 0;
        out_sample <= out_sample + 1;
      end else begin
        out_beat <= out_beat + 1;
      end
    end
  end

  // Quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rd_mm_rd_valid && !rd_on_valid && !rd_sch_ready);

  // Requests and the output stream held under back-pressure
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_mm_rd_valid && !mm_rd_rd_ready |=> rd_mm_rd_valid && $stable(
      rd_mm_rd_req
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_on_valid && !on_rd_ready |=> rd_on_valid && $stable(
      rd_on_beat
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rd_on_valid
  ) && (!rd_on_valid || !$isunknown(
      rd_on_beat
  )));

  // Only what the buffer can take is requested
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= longint'(BUF_BEATS));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) r3_valid_q |-> buf_in_ready);

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mm_rd_rd_valid |-> !track_empty);

  // Every slice of the request register loads exactly while it is empty
  a_req_empty_copies :
  assert property (@(posedge clk) disable iff (!rst_n) req_empty_q == {4{!req_valid_q}});

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_mm_rd_valid && !mm_rd_rd_ready |=> $stable(rd_mm_rd_req) && $stable(req_track_q));

  // Whole samples inside the beam's own ring, never wrapping
  a_req_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> (req_beats % BEATS == 0) && (req_samples >= 1) &&
                 (longint'(rd_mm_rd_req.addr) % BEATS == 0));

  a_req_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> (longint'(rd_mm_rd_req.addr) >= ring_low) &&
                 (longint'(rd_mm_rd_req.addr) + req_beats <= ring_high));

  a_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> longint'(rd_mm_rd_req.addr) ==
                 ring_low + (longint'(req_track_q_seq) % ring_depth) * SPEC_BEATS);

  // Only durable samples of the epoch are read, checked as the request is formed
  a_req_durable :
  assert property (@(posedge clk) disable iff (!rst_n) rq_form |-> form_ring.started && (pos_diff(
      form_ring.durable, rq_seq_q, rq_blk_q.pass
  ) >= longint'(rq_chunk_q)) && (pos_diff(
      rq_seq_q, form_ring.epoch, rq_blk_q.pass
  ) >= 0));

  // Block framing: samples in order, SPEC_BEATS beats each, last on the final beat
  a_frame_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire |-> int'(rd_on_beat.sample) == out_sample);

  a_frame_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire |-> rd_on_beat.last ==
                 ((out_sample == BLOCK_SAMPLES - 1) && (out_beat == SPEC_BEATS - 1)));

  a_frame_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && out_open |-> rd_on_beat.blk == out_blk);

  // Idle outside a halt means nothing left to stream
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_ctrl_idle && !ctrl_all_halt && !$past(
      ctrl_all_halt
  ) |-> !rd_on_valid);

  // Halt starts no new request
  a_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ctrl_all_halt
  ) && !$past(
      rd_mm_rd_valid
  ) |-> !rd_mm_rd_valid);

endmodule
