// FDMT input block reader checker

module mfrb_fdmt_reader_chk
  import mfrb_pkg::*;
#(
  parameter int unsigned BUF_BEATS     = 256,
  parameter int unsigned REQ_BEATS_MAX = 64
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
  input logic rq_form
);

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;
  localparam int unsigned BLOCK_SAMPLES = OVERLAP + BLOCK_LEN;
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam longint unsigned BEATS = longint'(SPEC_BEATS);
  localparam longint unsigned REQ_SAMPLES_MAX =
      (REQ_BEATS_MAX >= SPEC_BEATS) ? longint'(REQ_BEATS_MAX) / longint'(SPEC_BEATS) : 1;

  typedef ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] ring_all_t;

  // Block accepted from the scheduler, with the next sample still to request
  typedef struct {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0]  next;
    logic [SEQ_W-1:0]  stop;
    longint unsigned   restarts;
    logic              durable;
  } block_t;

  block_t                       accepted;
  block_t                       blocks        [$];
  ring_all_t                    formed        [$];
  ring_all_t                    form_state;
  logic                         req_known;
  block_t                       req_block;
  longint unsigned              req_expected;
  logic                         req_match_q;
  logic                         req_ring_q;
  logic                         req_durable_q;
  logic                         req_formed_q;
  logic                         req_fire;
  logic                         out_fire;
  longint unsigned              req_beats;
  longint unsigned              req_samples;
  longint unsigned              ring_depth;
  longint unsigned              ring_low;
  longint unsigned              ring_high;
  longint                       reserved;
  int                           out_beat;
  int                           out_sample;
  logic                         out_open;
  fdmt_blk_t                    out_blk;
  logic                         generation_q  [NUM_BEAMS][NUM_PASSES];
  longint unsigned              restarts_q    [NUM_BEAMS][NUM_PASSES];
  logic                         epoch_due_q;
  logic      [BEAM_W-1:0]       epoch_beam;
  logic      [PASS_W-1:0]       epoch_pass;
  longint unsigned              epoch_restarts;
  logic                         req_epoch_q;

  assign req_fire = rd_mm_rd_valid && mm_rd_rd_ready;
  assign out_fire = rd_on_valid && on_rd_ready;

  // Count the restarts of every beam and pass, one for each change of the
  // generation from one cycle to the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        for (int pass = 0; pass < NUM_PASSES; pass++) begin
          generation_q[beam][pass] <= 1'b0;
          restarts_q[beam][pass] <= 0;
        end
      end
    end else begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        for (int pass = 0; pass < NUM_PASSES; pass++) begin
          generation_q[beam][pass] <= rw_all_ring_state[beam][pass].generation;
          if (rw_all_ring_state[beam][pass].generation != generation_q[beam][pass]) begin
            restarts_q[beam][pass] <= restarts_q[beam][pass] + 1;
          end
        end
      end
    end
  end

  // Restarts up to and including the present cycle
  function automatic longint unsigned restarts_now(logic [BEAM_W-1:0] beam,
                                                   logic [PASS_W-1:0] pass);
    return restarts_q[beam][pass] +
           ((rw_all_ring_state[beam][pass].generation != generation_q[beam][pass]) ? 1 : 0);
  endfunction

  // Samples a block still has to request, and the length of its next request
  function automatic longint unsigned samples_left(block_t block);
    return longint'(pass_diff(block.stop, block.next, block.pass));
  endfunction

  function automatic longint unsigned chunk_of(block_t block);
    longint unsigned depth;
    longint unsigned chunk;
    depth = (block.pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
    chunk = depth - (longint'(block.next) % depth);
    if (samples_left(block) < chunk) chunk = samples_left(block);
    if (REQ_SAMPLES_MAX < chunk) chunk = REQ_SAMPLES_MAX;
    return chunk;
  endfunction

  function automatic longint unsigned ring_base(logic [BEAM_W-1:0] beam, logic [PASS_W-1:0] pass);
    longint unsigned base;
    case (pass)
      PASS_W'(0): base = longint'(ctrl_all_mem_cfg.hist_base) << PAGE_SHIFT;
      PASS_W'(1): base = longint'(ctrl_all_mem_cfg.p1_base) << PAGE_SHIFT;
      default:    base = longint'(ctrl_all_mem_cfg.p2_base) << PAGE_SHIFT;
    endcase
    return base + longint'(beam) * ((pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH)) * BEATS;
  endfunction

  function automatic longint unsigned slot_addr(block_t block);
    longint unsigned depth;
    depth = (block.pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
    return ring_base(block.beam, block.pass) + (longint'(block.next) % depth) * BEATS;
  endfunction

  function automatic logic block_done(block_t block);
    return $signed(pass_diff(block.stop, block.next, block.pass)) <= 0;
  endfunction

  // Size of the request
  always_comb begin
    req_beats   = longint'(rd_mm_rd_req.len) + 1;
    req_samples = req_beats / BEATS;
  end

  // Split every accepted block into requests as the reader must
  // A block whose beam restarts, or that the scheduler issued just before a
  // restart and so is not durable in the epoch it is accepted in, may stop
  // short. A request that does not continue such a block is taken as the
  // first of the next block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      blocks.delete();
      formed.delete();
      req_match_q <= 1'b1;
      req_ring_q <= 1'b1;
      req_durable_q <= 1'b1;
      req_formed_q <= 1'b1;
      req_epoch_q <= 1'b1;
      epoch_due_q <= 1'b0;
      epoch_beam = '0;
      epoch_pass = '0;
      epoch_restarts = 0;
    end else begin
      if (rq_form) begin
        formed.push_back(rw_all_ring_state);
      end

      // Take the restart count as the reader takes the epoch, a cycle after
      // acceptance, and see that no request follows a later restart
      if (epoch_due_q) begin
        epoch_restarts = restarts_now(epoch_beam, epoch_pass);
      end
      epoch_due_q <= sch_rd_valid && rd_sch_ready;
      req_epoch_q <= !rq_form || (restarts_now(epoch_beam, epoch_pass) == epoch_restarts);

      if (req_fire) begin
        while ((blocks.size() > 0) && (block_done(blocks[0]) ||
               ((!blocks[0].durable ||
                 (restarts_now(blocks[0].beam, blocks[0].pass) != blocks[0].restarts)) &&
                (longint'(rd_mm_rd_req.addr) != slot_addr(blocks[0]))))) begin
          void'(blocks.pop_front());
        end
        req_formed_q <= formed.size() > 0;
        req_match_q <= 1'b0;
        req_ring_q <= 1'b0;
        req_durable_q <= 1'b0;
        if (blocks.size() > 0) begin
          req_block = blocks[0];
          req_expected = chunk_of(req_block);
          ring_depth = (req_block.pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
          ring_low = ring_base(req_block.beam, req_block.pass);
          ring_high = ring_low + ring_depth * BEATS;
          req_ring_q <= (longint'(rd_mm_rd_req.addr) >= ring_low) &&
                        (longint'(rd_mm_rd_req.addr) + req_beats <= ring_high);
          req_match_q <= (longint'(rd_mm_rd_req.addr) == slot_addr(req_block)) &&
                         (req_beats == req_expected * BEATS);
          if (formed.size() > 0) begin
            form_state = formed[0];
            req_durable_q <= form_state[req_block.beam][req_block.pass].started &&
                ($signed(pass_diff(form_state[req_block.beam][req_block.pass].durable,
                                   req_block.next, req_block.pass)) >= $signed(SEQ_W'(req_expected))) &&
                ($signed(pass_diff(req_block.next, form_state[req_block.beam][req_block.pass].epoch,
                                   req_block.pass)) >= 0);
          end
          blocks[0].next = pass_wrap(blocks[0].next + SEQ_W'(req_expected), req_block.pass);
        end
        if (formed.size() > 0) begin
          void'(formed.pop_front());
        end
      end else begin
        req_match_q <= 1'b1;
        req_ring_q <= 1'b1;
        req_durable_q <= 1'b1;
        req_formed_q <= 1'b1;
      end

      // Take the epoch of the beam and pass as the block is accepted
      if (sch_rd_valid && rd_sch_ready) begin
        accepted.beam = sch_rd_blk.beam;
        accepted.pass = sch_rd_blk.pass;
        accepted.stop = pass_wrap(sch_rd_blk.start + SEQ_W'(BLOCK_LEN), sch_rd_blk.pass);
        accepted.next = pass_wrap(sch_rd_blk.start - SEQ_W'(OVERLAP), sch_rd_blk.pass);
        if (pass_before(accepted.next, rw_all_ring_state[sch_rd_blk.beam][sch_rd_blk.pass].epoch,
                        sch_rd_blk.pass)) begin
          accepted.next = rw_all_ring_state[sch_rd_blk.beam][sch_rd_blk.pass].epoch;
        end
        accepted.restarts = restarts_now(sch_rd_blk.beam, sch_rd_blk.pass);
        accepted.durable = rw_all_ring_state[sch_rd_blk.beam][sch_rd_blk.pass].started &&
                           !pass_before(rw_all_ring_state[sch_rd_blk.beam][sch_rd_blk.pass].durable,
                                        accepted.stop, sch_rd_blk.pass);
        blocks.push_back(accepted);
        epoch_beam = sch_rd_blk.beam;
        epoch_pass = sch_rd_blk.pass;
      end
    end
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
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) req_ring_q);

  // Every request continues the split of its block, read when it was formed
  // The outcome is compared a cycle after the request is taken.
  a_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) req_match_q);

  a_req_formed :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) req_formed_q);

  // Only durable samples of the epoch are read, as the ring stood when the
  // request was formed
  a_req_durable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) req_durable_q);

  // No request for a block once its beam and pass have restarted after the
  // reader took the epoch, however many restarts came
  a_req_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) req_epoch_q);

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
