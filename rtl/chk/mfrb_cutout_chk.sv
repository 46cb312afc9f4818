// Cut-out DMA checker

module mfrb_cutout_chk
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input logic                               clk,
  input logic                               rst_n,
  input logic                               ctrl_all_halt,
  input logic                               ctrl_all_clear,
  input mem_cfg_t                           ctrl_all_mem_cfg,
  input ring_state_t  [      NUM_BEAMS-1:0] ring_hist,
  input logic                               cq_dma_adm_valid,
  input logic                               dma_cq_adm_valid,
  input rec_trigger_t                       dma_cq_adm_trigger,
  input logic                               dma_mm_rd_valid,
  input mm_rd_req_t                         dma_mm_rd_req,
  input logic                               mm_dma_rd_ready,
  input logic                               mm_dma_rd_valid,
  input logic                               dma_mm_wr_valid,
  input mm_wr_beat_t                        dma_mm_wr_beat,
  input logic                               mm_dma_wr_ready,
  input logic                               mm_dma_wr_done,
  input logic                               dma_out_cutout_valid,
  input rec_cutout_t                        dma_out_cutout,
  input logic                               out_dma_cutout_ready,
  input logic         [                7:0] dma_ctrl_fill,
  input logic                               dma_ctrl_cutout_done,
  input logic                               dma_ctrl_cutout_refused,
  input logic                               dma_ctrl_cutout_incomplete,
  input logic                               dma_ctrl_cutout_timeout,
  input logic                               dma_ctrl_idle,
  input logic                               queue_push,
  input cut_entry_t                         queue_entry,
  input logic                               queue_in_ready,
  input logic                               queue_pop,
  input logic         [CUT_BUF_LEVEL_W-1:0] copy_buf_reserved,
  input logic                               copy_incomplete
);

  localparam int unsigned PAGE_BEAT_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam int unsigned WIDE_W = MEM_ADDR_W + 16;
  localparam longint unsigned RING_BEATS = HIST_DEPTH * SPEC_BEATS;

  typedef struct {
    logic [SLOT_W-1:0]    fill;
    logic [SLOT_W-1:0]    slot;
    logic [BEAM_W-1:0]    beam;
    logic [SEQ_W-1:0]     first;
    logic [CUT_LEN_W-1:0] len;
    logic                 stale;
    logic                 restarted;
  } copy_t;

  copy_t                 waiting           [$];
  copy_t                 active_copy;
  copy_t                 reported          [$];
  logic                  active_q;
  logic  [   WIDE_W-1:0] outstanding_beats;
  logic  [   WIDE_W-1:0] rd_first;
  logic  [   WIDE_W-1:0] rd_last;
  logic  [   WIDE_W-1:0] ring_lo;
  logic  [   WIDE_W-1:0] ring_hi;
  logic  [   WIDE_W-1:0] slot_lo;
  logic  [   WIDE_W-1:0] slot_hi;
  logic  [   WIDE_W-1:0] region_hi;
  logic  [   WIDE_W-1:0] wr_addr;
  logic                  rd_take;
  logic                  wr_take;
  logic                  behind;
  logic                  record_sent;
  logic                  sent_q;
  logic  [          7:0] sent_status_q;
  copy_t                 admitted;
  copy_t                 sent_copy;
  logic  [NUM_BEAMS-1:0] generation_seen;
  logic  [    SEQ_W-1:0] beat_seq          [$];
  logic  [    SEQ_W-1:0] next_seq;
  logic  [    SEQ_W-1:0] span_end;
  logic  [    SEQ_W-1:0] read_seq;
  logic  [   WIDE_W-1:0] read_beats;
  logic  [    SEQ_W-1:0] read_samples;
  logic  [    SEQ_W-1:0] span_cap;
  logic                  copy_generation;
  logic                  reads_open;
  logic                  reads_seen;
  logic                  oldest_valid_q;
  logic  [    SEQ_W-1:0] oldest_seq_q;
  logic  [    SEQ_W-1:0] next_seq_q;

  // Sample of the active span that a ring beat address holds
  function automatic logic [SEQ_W-1:0] read_sample(input logic [WIDE_W-1:0] addr);
    logic [WIDE_W-1:0] base;
    logic [WIDE_W-1:0] offset;
    logic [SEQ_W-1:0]  index;
    base   = (WIDE_W'(ctrl_all_mem_cfg.hist_base) << PAGE_BEAT_SHIFT) +
             WIDE_W'(active_copy.beam) * WIDE_W'(RING_BEATS);
    offset = (addr - base) / WIDE_W'(SPEC_BEATS);
    index  = SEQ_W'(offset);
    return active_copy.first + ((index - active_copy.first) & SEQ_W'(HIST_DEPTH - 1));
  endfunction

  // Sample of the active span that a slot beat address holds
  function automatic logic [SEQ_W-1:0] slot_sample(input logic [WIDE_W-1:0] addr);
    logic [WIDE_W-1:0] base;
    logic [WIDE_W-1:0] offset;
    base   = (WIDE_W'(ctrl_all_mem_cfg.cutout_base) +
              WIDE_W'(active_copy.slot) * WIDE_W'(ctrl_all_mem_cfg.cutout_slot_size)) << PAGE_BEAT_SHIFT;
    offset = (addr - base) / WIDE_W'(SPEC_BEATS);
    return active_copy.first + SEQ_W'(offset);
  endfunction

  assign rd_take = dma_mm_rd_valid && mm_dma_rd_ready;
  assign wr_take = dma_mm_wr_valid && mm_dma_wr_ready;

  // Follow the admitted cut-outs into the copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      waiting.delete();
      reported.delete();
      active_q = 1'b0;
      outstanding_beats = '0;
      generation_seen = '0;
      beat_seq.delete();
      reads_open = 1'b0;
      reads_seen = 1'b0;
      oldest_valid_q <= 1'b0;
      oldest_seq_q <= '0;
      next_seq_q <= '0;
    end else begin
      if (queue_push) begin
        admitted.fill = dma_ctrl_fill - 1'b1;
        admitted.slot = queue_entry.slot;
        admitted.beam = queue_entry.beam;
        admitted.first = queue_entry.first;
        admitted.len = queue_entry.len;
        admitted.stale = queue_entry.stale;
        admitted.restarted = 1'b0;
        waiting.push_back(admitted);
      end

      // Mark the waiting entries of a beam that restarts
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        if (ring_hist[beam].generation != generation_seen[beam]) begin
          foreach (waiting[index]) begin
            if (waiting[index].beam == BEAM_W'(beam)) waiting[index].restarted = 1'b1;
          end
          generation_seen[beam] = ring_hist[beam].generation;
        end
      end
      if (queue_pop) begin
        active_copy = waiting.pop_front();
        active_q = 1'b1;
        reported.push_back(active_copy);

        // Start the read position at the first sample of the epoch
        span_cap = SEQ_W'((64'(ctrl_all_mem_cfg.cutout_slot_size) << 12) / NUM_CHANNELS);
        span_end = active_copy.first +
                   ((SEQ_W'(active_copy.len) < span_cap) ? SEQ_W'(active_copy.len) : span_cap);
        next_seq = active_copy.first;
        if (seq_before(next_seq, ring_hist[active_copy.beam].epoch)) begin
          next_seq = ring_hist[active_copy.beam].epoch;
        end
        copy_generation = ring_hist[active_copy.beam].generation;
        reads_seen = 1'b0;
        reads_open = !active_copy.stale && !active_copy.restarted &&
                     seq_before(next_seq, span_end);
      end

      // Follow the samples of the copy's reads until their data returns
      if (active_q && (ring_hist[active_copy.beam].generation != copy_generation)) begin
        reads_open = 1'b0;
      end
      if (rd_take) begin
        reads_seen = 1'b1;
        read_seq = read_sample(rd_first);
        read_beats = WIDE_W'(dma_mm_rd_req.len) + 1'b1;
        read_samples = SEQ_W'(read_beats / WIDE_W'(SPEC_BEATS));
        for (int beat = 0; beat <= int'(dma_mm_rd_req.len); beat++) begin
          beat_seq.push_back(read_seq + SEQ_W'(beat / SPEC_BEATS));
        end
        next_seq = read_seq + read_samples;
        if (!seq_before(next_seq, span_end)) begin
          reads_open = 1'b0;
        end
      end
      if (mm_dma_rd_valid && (beat_seq.size() > 0)) begin
        void'(beat_seq.pop_front());
      end

      // A slot write of a sample not yet read means the copy gave up the rest
      if (wr_take && active_q && !seq_before(slot_sample(wr_addr), next_seq)) begin
        reads_open = 1'b0;
      end
      if (dma_out_cutout_valid && out_dma_cutout_ready) begin
        sent_copy = reported.pop_front();
      end
      outstanding_beats = outstanding_beats +
                          (rd_take ? WIDE_W'(dma_mm_rd_req.len) + 1'b1 : '0) -
                          WIDE_W'(mm_dma_rd_valid);

      // Publish the read position for the next cycle
      // The unit places a new copy for a few cycles before its position is
      // live, so the position is compared only from the copy's first read.
      oldest_valid_q <= reads_seen && ((beat_seq.size() > 0) || reads_open);
      oldest_seq_q <= (beat_seq.size() > 0) ? beat_seq[0] : next_seq;
      next_seq_q <= next_seq;
    end
  end

  // Every admission finds a released slot
  // Admission takes both counts from the cycle before its decision.
  a_slot_free_at_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> SLOTS_W'(SLOT_W'(dma_ctrl_fill - 1'b1 - $past(
      ctrl_all_mem_cfg.cutout_release, 2
  ))) < $past(
      ctrl_all_mem_cfg.cutout_slots, 2
  ));

  // A refusal by the slot rule finds every slot taken
  a_slot_taken_at_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cq_adm_valid && dma_cq_adm_trigger.flags[TRIG_FLAG_NO_SLOT] |->
    SLOTS_W'(SLOT_W'(dma_ctrl_fill - $past(
      ctrl_all_mem_cfg.cutout_release, 2
  ))) >= $past(
      ctrl_all_mem_cfg.cutout_slots, 2
  ));

  a_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> SLOTS_W'(queue_entry.slot) < ctrl_all_mem_cfg.cutout_slots);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_in_ready);

  a_admitted_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cq_adm_valid |-> queue_push == dma_cq_adm_trigger.flags[TRIG_FLAG_ADMITTED]);

  a_one_flag :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cq_adm_valid |-> $onehot(
      dma_cq_adm_trigger.flags[2:0]
  ));

  a_refused_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_ctrl_cutout_refused == (dma_cq_adm_valid && !queue_push));

  // The slot being written has been released by software since its last use
  // Count modulo 256 as admission does, because a cast to the wider compare
  // would widen the subtract and misread a release count ahead of the fill.
  a_slot_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> active_q && (SLOTS_W'(SLOT_W'(active_copy.fill - ctrl_all_mem_cfg.cutout_release)) <
      ctrl_all_mem_cfg.cutout_slots));

  // Every write lies inside the slot of the cut-out being copied
  assign wr_addr = WIDE_W'(dma_mm_wr_beat.addr);
  assign slot_lo = (WIDE_W'(ctrl_all_mem_cfg.cutout_base) +
                    WIDE_W'(active_copy.slot) * WIDE_W'(ctrl_all_mem_cfg.cutout_slot_size))
                   << PAGE_BEAT_SHIFT;
  assign slot_hi = slot_lo + (WIDE_W'(ctrl_all_mem_cfg.cutout_slot_size) << PAGE_BEAT_SHIFT);
  assign region_hi = (WIDE_W'(ctrl_all_mem_cfg.cutout_base) +
                      WIDE_W'(ctrl_all_mem_cfg.cutout_slots) *
                      WIDE_W'(ctrl_all_mem_cfg.cutout_slot_size)) << PAGE_BEAT_SHIFT;

  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> (wr_addr >= slot_lo) && (wr_addr < slot_hi) && (wr_addr < region_hi));

  a_write_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> &dma_mm_wr_beat.strb);

  // Every read lies inside the history ring of the beam being copied
  assign rd_first = WIDE_W'(dma_mm_rd_req.addr);
  assign rd_last = rd_first + WIDE_W'(dma_mm_rd_req.len);
  assign ring_lo = (WIDE_W'(ctrl_all_mem_cfg.hist_base) << PAGE_BEAT_SHIFT) +
                   WIDE_W'(active_copy.beam) * WIDE_W'(RING_BEATS);
  assign ring_hi = ring_lo + WIDE_W'(RING_BEATS);

  a_read_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_take |-> active_q && (rd_first >= ring_lo) && (rd_last < ring_hi));

  a_read_whole_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_take |-> ((dma_mm_rd_req.addr & MEM_ADDR_W'(SPEC_BEATS - 1)) == '0) &&
      (((WIDE_W'(dma_mm_rd_req.len) + 1'b1) & WIDE_W'(SPEC_BEATS - 1)) == '0));

  // Reads follow the span in order from its first sample of the epoch
  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_take |-> active_q && (read_sample(rd_first) == next_seq_q));

  // Read data is requested only with room for it in the buffer
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (outstanding_beats <= WIDE_W'(copy_buf_reserved)) &&
    (copy_buf_reserved <= CUT_BUF_LEVEL_W'(CUT_BUF_BEATS)));

  // The read position never falls below valid_from without the flag
  // The position is the oldest sample of the span whose data has not
  // returned, taken from the read requests and the returned beats.
  assign behind = active_q && oldest_valid_q &&
                  seq_before(oldest_seq_q, ring_hist[active_copy.beam].valid_from);

  a_overtaken_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) behind |-> ##2 copy_incomplete);

  // Reduce the queue checks to single bits
  // The simulator copies every variable that a property reads on each
  // evaluation, and a copied queue allocates memory. These results are public
  // so that their expressions are not folded back into the properties.
  logic record_matches  /* verilator public_flat_rd */;
  logic record_stale  /* verilator public_flat_rd */;

  always_comb begin
    record_matches = (reported.size() > 0) && (dma_out_cutout.slot == reported[0].slot) &&
      (dma_out_cutout.span_start == reported[0].first) &&
      (dma_out_cutout.head.beam == 8'(reported[0].beam));
    record_stale = (reported.size() > 0) && reported[0].stale;
  end

  // Completion records in admission order, with the fields of their trigger
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && out_dma_cutout_ready |-> record_matches);

  // A cut-out of an earlier epoch's cluster reads nothing and is never complete
  a_stale_no_read :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_take |-> !active_copy.stale);

  a_restarted_no_read :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_take |-> !active_copy.restarted);

  a_stale_incomplete :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && out_dma_cutout_ready && record_stale |->
      (dma_out_cutout.status != CUT_COMPLETE));

  // Known status, counted once under its own event a cycle after it leaves
  assign record_sent = dma_out_cutout_valid && out_dma_cutout_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      sent_status_q <= '0;
    end else begin
      sent_q <= record_sent;
      sent_status_q <= dma_out_cutout.status;
    end
  end

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_sent |-> (dma_out_cutout.status == CUT_COMPLETE) ||
      (dma_out_cutout.status == CUT_INCOMPLETE) || (dma_out_cutout.status == CUT_TIMED_OUT));

  a_status_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dma_ctrl_cutout_done == (sent_q && (sent_status_q == CUT_COMPLETE))) &&
    (dma_ctrl_cutout_incomplete == (sent_q && (sent_status_q == CUT_INCOMPLETE))) &&
    (dma_ctrl_cutout_timeout == (sent_q && (sent_status_q == CUT_TIMED_OUT))));

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && !out_dma_cutout_ready && !ctrl_all_clear |=>
      dma_out_cutout_valid && $stable(
      dma_out_cutout
  ));

  // No memory work under halt once idle
  a_halt_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_halt && dma_ctrl_idle |-> !dma_mm_rd_valid && !dma_mm_wr_valid);

  // Cover the outcomes
  c_refused_late :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_cq_adm_valid && dma_cq_adm_trigger.flags[TRIG_FLAG_LATE]);

  c_refused_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_cq_adm_valid && dma_cq_adm_trigger.flags[TRIG_FLAG_NO_SLOT]);

  c_incomplete :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && (dma_out_cutout.status != CUT_COMPLETE));

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n) queue_push && queue_entry.stale);

  c_restarted_in_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_pop && waiting.size() > 0 &&
    waiting[0].restarted);

  c_timed_out :
  cover property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && (dma_out_cutout.status == CUT_TIMED_OUT));

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) mm_dma_wr_done);

endmodule
