// Ring writer checker

module mfrb_ring_writer_chk
  import mfrb_pkg::*;
#(
  parameter int unsigned SPEC_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic                                                     ctrl_all_halt,
  input logic                                                     ctrl_all_clear,
  input logic        [     PAGE_W-1:0]                            ctrl_rw_hist_base,
  input logic        [     PAGE_W-1:0]                            ctrl_rw_p1_base,
  input logic        [     PAGE_W-1:0]                            ctrl_rw_p2_base,
  input logic        [ NUM_PASSES-1:0]                            dec_rw_valid,
  input dec_beat_t   [ NUM_PASSES-1:0]                            dec_rw_beat,
  input logic        [ NUM_PASSES-1:0]                            rw_dec_ready,
  input logic                                                     rw_mm_wr_valid,
  input mm_wr_beat_t                                              rw_mm_wr_beat,
  input logic                                                     rw_mm_wr_fill,
  input logic                                                     mm_rw_wr_ready,
  input logic                                                     mm_rw_wr_done,
  input ring_state_t [  NUM_BEAMS-1:0][NUM_PASSES-1:0]            rw_all_ring_state,
  input logic        [  NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest,
  input logic        [  NUM_BEAMS-1:0][NUM_PASSES-1:0]            rd_rw_oldest_valid,
  input logic                                                     rw_ctrl_idle,
  input logic        [     PASS_W-1:0]                            iss_out_pass,
  input logic        [     BEAM_W-1:0]                            iss_out_beam,
  input logic        [      SEQ_W-1:0]                            iss_out_seq,
  input logic        [SPEC_BEAT_W-1:0]                            iss_out_index,
  input logic                                                     iss_out_live,
  input logic                                                     fill_iss_valid,
  input logic        [PASS_W+BEAM_W-1:0]                          fill_iss_entry,
  input logic        [      SEQ_W-1:0]                            fill_iss_seq,
  input logic                                                     iss_fill_take,
  input logic        [ NUM_PASSES-1:0]                            pack_wr_take,
  input fe_desc_t    [ NUM_PASSES-1:0]                            pack_wr_desc,
  input logic        [ NUM_PASSES-1:0]                            pack_gapq_push,
  input logic        [ NUM_PASSES-1:0]                            gapq_pack_room,
  input logic        [ NUM_PASSES-1:0][    BEAM_W-1:0]            pack_trk_beam,
  input logic        [ NUM_PASSES-1:0][     SEQ_W-1:0]            pack_trk_seq,
  input logic        [ NUM_PASSES-1:0][     GAP_W-1:0]            pack_trk_count,
  input logic        [ NUM_PASSES-1:0]                            gapq_trk_take,
  input logic        [ NUM_PASSES-1:0][    BEAM_W-1:0]            gapq_trk_beam,
  input logic        [ NUM_PASSES-1:0][     SEQ_W-1:0]            gapq_trk_seq,
  input logic        [ NUM_PASSES-1:0][     SEQ_W-1:0]            gapq_trk_next,
  input logic        [ NUM_PASSES-1:0][     GAP_W-1:0]            gapq_trk_count,
  input logic        [ NUM_PASSES-1:0]                            gapq_wr_empty
);

  localparam int unsigned NUM_ENTRIES = NUM_PASSES * NUM_BEAMS;
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;

  typedef struct {
    int entry;
    longint seq;
  } mark_t;

  typedef struct {
    int beam;
    logic [SEQ_W-1:0] seq;
    logic [GAP_W-1:0] count;
  } queued_t;

  logic                              mm_fire;
  logic                              mm_mark;
  longint unsigned                   ring_depth;
  longint unsigned                   region_base;
  longint unsigned                   expect_addr;
  longint signed                     old_sample;
  ring_state_t                       out_state;
  logic                              slot_ok;
  logic                              cover_ok;
  logic                              addr_ok;
  logic                              region_ok;

  mark_t                             marks             [          $];
  bit                                incomplete        [NUM_ENTRIES] [longint];
  logic            [      SEQ_W-1:0] epoch_of          [NUM_ENTRIES];
  logic            [NUM_ENTRIES-1:0] durable_ok;
  int                                done_without_mark;
  queued_t                           queued            [ NUM_PASSES] [$];
  logic            [ NUM_PASSES-1:0] queue_ok;

  function automatic longint signed pos_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                             logic [PASS_W-1:0] pass);
    return longint'($signed(pass_diff(a, b, pass)));
  endfunction

  // Key the samples of an entry by their distance from its epoch, so that the
  // lowest key is the oldest sample across the sequence wrap
  function automatic longint epoch_key(int entry, logic [SEQ_W-1:0] seq);
    return longint'(pass_wrap(seq - epoch_of[entry], PASS_W'(entry / NUM_BEAMS)));
  endfunction

  function automatic int entry_of(int pass, int beam);
    return pass * NUM_BEAMS + beam;
  endfunction

  assign mm_fire = rw_mm_wr_valid && mm_rw_wr_ready;
  assign mm_mark = mm_fire && rw_mm_wr_beat.mark;

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rw_mm_wr_valid && (rw_dec_ready == '0));

  // Memory write held under back-pressure
  a_mm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rw_mm_wr_valid && !mm_rw_wr_ready |=> rw_mm_wr_valid && $stable(
      rw_mm_wr_beat
  ));

  // Gap-fill beats are zeros and keep their kind while held
  a_fill_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rw_mm_wr_valid && rw_mm_wr_fill |-> (rw_mm_wr_beat.data == '0));

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rw_mm_wr_valid && !mm_rw_wr_ready |=> $stable(
      rw_mm_wr_fill
  ));

  a_fill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !rw_mm_wr_valid |-> !rw_mm_wr_fill);

  a_mm_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rw_mm_wr_valid
  ) && (!rw_mm_wr_valid || !$isunknown(
      rw_mm_wr_beat.addr
  )));

  // Input streams held under back-pressure
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_in
    a_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_rw_valid[pass] && !rw_dec_ready[pass] |=>
      dec_rw_valid[pass] && $stable(
        dec_rw_beat[pass]
    ));
  end

  // Expected slot of the beat on the port
  always_comb begin
    ring_depth = (iss_out_pass == '0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
    case (iss_out_pass)
      PASS_W'(0): region_base = longint'(ctrl_rw_hist_base) << PAGE_SHIFT;
      PASS_W'(1): region_base = longint'(ctrl_rw_p1_base) << PAGE_SHIFT;
      default:    region_base = longint'(ctrl_rw_p2_base) << PAGE_SHIFT;
    endcase
    expect_addr = region_base +
                  ((longint'(iss_out_beam) * ring_depth + (longint'(iss_out_seq) % ring_depth)) *
                   SPEC_BEATS) + longint'(iss_out_index);
    addr_ok = longint'(rw_mm_wr_beat.addr) == expect_addr;
    region_ok = (longint'(rw_mm_wr_beat.addr) >= region_base) &&
                (longint'(rw_mm_wr_beat.addr) < region_base + NUM_BEAMS * ring_depth * SPEC_BEATS);
    out_state = rw_all_ring_state[iss_out_beam][iss_out_pass];
    old_sample = longint'(iss_out_seq) - longint'(ring_depth);
  end

  // Every write lands in its own ring region, at the slot of its sample
  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire |-> addr_ok && region_ok);

  a_mark_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    mm_fire |-> rw_mm_wr_beat.mark == (32'(iss_out_index) == SPEC_BEATS - 1));

  a_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire |-> &rw_mm_wr_beat.strb);

  // The slot's old sample is below valid_from, or no reader needs it
  always_comb begin
    slot_ok = 1'b1;
    if (rd_rw_oldest_valid[iss_out_beam][iss_out_pass] && (pos_diff(
            SEQ_W'(old_sample), rd_rw_oldest[iss_out_beam][iss_out_pass], iss_out_pass
        ) >= 0) && (pos_diff(
            SEQ_W'(old_sample), out_state.valid_from, iss_out_pass
        ) >= 0)) begin
      slot_ok = 1'b0;
    end
    cover_ok = pos_diff(iss_out_seq, out_state.valid_from, iss_out_pass) < longint'(ring_depth);
  end

  a_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire |-> slot_ok);

  a_valid_from_cover :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire |-> cover_ok);

  // A live sample takes valid_from no closer than two blocks and the input
  // overlap, less one, below durable, so a reader that waits on durable never
  // loses a sample to it
  localparam int unsigned HOLD_MARGIN = 2 * BLOCK_LEN + mfrb_fdmt_tab_pkg::INPUT_OVERLAP;

  logic live_margin_ok;

  assign live_margin_ok = pos_diff(
      out_state.durable, SEQ_W'(old_sample + 1), iss_out_pass
  ) >= longint'(HOLD_MARGIN) - 1;

  a_live_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
    mm_fire && iss_out_live && (iss_out_index == '0) |-> live_margin_ok);

  // A fill beat never lands on a slot that a newer live sample has taken
  a_fill_current :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire && !iss_out_live |-> pos_diff(
      iss_out_seq, out_state.valid_from, iss_out_pass
  ) >= 0);

  // Check that a fill sample taken by the issue stage still owns its slot.
  // The issue stage writes every fill sample and relies on the lead rule,
  // which keeps every write of the beam and pass within LEAD_MAX of a floor
  // that never passes an unwritten fill sample.
  logic [PASS_W-1:0] fill_pass;
  logic [BEAM_W-1:0] fill_beam;

  assign fill_pass = fill_iss_entry[PASS_W+BEAM_W-1:BEAM_W];
  assign fill_beam = fill_iss_entry[BEAM_W-1:0];

  a_fill_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_iss_valid && iss_fill_take |-> pos_diff(
      fill_iss_seq, rw_all_ring_state[fill_beam][fill_pass].valid_from, fill_pass
  ) >= 0);

  // The beats of one sample leave as one run at consecutive addresses
  logic                  in_run_q;
  logic [MEM_ADDR_W-1:0] run_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_q   <= 1'b0;
      run_addr_q <= '0;
    end else if (mm_fire) begin
      in_run_q   <= !rw_mm_wr_beat.mark;
      run_addr_q <= rw_mm_wr_beat.addr + 1'b1;
    end
  end

  a_sample_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    mm_fire && in_run_q |-> rw_mm_wr_beat.addr == run_addr_q);

  // Completions never outnumber marked beats
  a_done_marked :
  assert property (@(posedge clk) disable iff (!rst_n) done_without_mark == 0);

  // Nothing new after halt has settled, and clear only when idle
  a_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_halt && rw_ctrl_idle |=> !ctrl_all_halt || !rw_mm_wr_valid);

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> rw_ctrl_idle);

  // Check durable against the set as it stood, then update the set. Both are
  // done in one block so that a sample taken in this cycle is never compared
  // with positions that still belong to the previous epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      marks.delete();
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        incomplete[entry].delete();
        epoch_of[entry] = '0;
      end
      done_without_mark <= 0;
      durable_ok <= '1;
    end else begin
      // Durable never passes a sample that is not complete
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        for (int beam = 0; beam < NUM_BEAMS; beam++) begin
          int entry;
          longint lowest;
          longint durable;
          bit found;

          entry   = entry_of(pass, beam);
          durable = epoch_key(entry, rw_all_ring_state[beam][pass].durable);
          durable_ok[entry] <= 1'b1;
          // Wait until the tracker has taken the epoch of the set
          found = incomplete[entry].first(lowest) == 1;
          if (found && (rw_all_ring_state[beam][pass].epoch == epoch_of[entry])) begin
            durable_ok[entry] <= durable <= lowest;
            if (durable > lowest) begin
              $display("%t durable %0d of beam %0d pass %0d passes incomplete sample %0d", $time,
                       rw_all_ring_state[beam][pass].durable, beam, pass, pass_wrap(
                       epoch_of[entry] + SEQ_W'(lowest), PASS_W'(pass)));
            end
          end
        end
      end

      // Shadow the samples that the packers took but that are not yet complete
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        fe_desc_t desc;
        int entry;

        desc  = pack_wr_desc[pass];
        entry = entry_of(pass, int'(desc.beam));
        if (pack_wr_take[pass] && !ctrl_all_halt) begin
          case (desc.kind)
            FE_RESYNC: begin
              incomplete[entry].delete();
              epoch_of[entry] = desc.seq;
            end
            FE_GAP: begin
              for (int sample = 0; sample < int'(desc.count); sample ++) begin
                incomplete[entry][epoch_key(entry, desc.seq+SEQ_W'(sample))] = 1'b1;
              end
            end
            default: incomplete[entry][epoch_key(entry, desc.seq)] = 1'b1;
          endcase
        end
      end
      if (mm_mark) begin
        marks.push_back('{entry: entry_of(int'(iss_out_pass), int'(iss_out_beam)),
                        seq: longint'(iss_out_seq)});
      end
      if (mm_rw_wr_done) begin
        if (marks.size() == 0) begin
          done_without_mark <= done_without_mark + 1;
        end else begin
          mark_t head;

          head = marks.pop_front();
          incomplete[head.entry].delete(epoch_key(head.entry, SEQ_W'(head.seq)));
        end
      end
    end
  end

  // Every queued gap leaves its queue once, in the order it came
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) queued[pass].delete();
      queue_ok <= '1;
    end else begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        queue_ok[pass] <= 1'b1;
        if (gapq_trk_take[pass]) begin
          queued_t head;

          if (queued[pass].size() == 0) begin
            queue_ok[pass] <= 1'b0;
            $display("%t pass %0d gap queue hands over an entry it never took", $time, pass);
          end else begin
            head = queued[pass].pop_front();
            if ((int'(gapq_trk_beam[pass]) != head.beam) || (gapq_trk_seq[pass] != head.seq) ||
                (gapq_trk_count[pass] != head.count) ||
                (gapq_trk_next[pass] != pass_wrap(
                    head.seq + SEQ_W'(head.count), PASS_W'(pass)
                ))) begin
              queue_ok[pass] <= 1'b0;
              $display("%t pass %0d gap queue hands over beam %0d at %0d, expected beam %0d at %0d",
                       $time, pass, gapq_trk_beam[pass], gapq_trk_seq[pass], head.beam, head.seq);
            end
          end
        end
        if (pack_gapq_push[pass]) begin
          queued[pass].push_back('{beam: int'(pack_trk_beam[pass]), seq: pack_trk_seq[pass],
                                 count: pack_trk_count[pass]});
        end
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_ok);

  // The packer pushes only into room, and an idle writer holds no queued gap
  logic [NUM_PASSES-1:0] room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '0;
    end else begin
      room_q <= gapq_pack_room;
    end
  end

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_queue
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) pack_gapq_push[pass] |-> room_q[pass]);

    a_queue_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      rw_ctrl_idle && !ctrl_all_halt |-> gapq_wr_empty[pass]);
  end

  // Sampled one cycle late, against the set as it stood
  a_durable_complete :
  assert property (@(posedge clk) disable iff (!rst_n) &durable_ok);

  // Positions never move back within an epoch
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
    for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
      localparam logic [PASS_W-1:0] PASS = PASS_W'(pass);

      ring_state_t state;
      ring_state_t prev_q;
      logic        same_epoch;

      assign state = rw_all_ring_state[beam][pass];

      // Keep the previous state in a flop. Verilator 5.052 takes $past of a
      // signal declared in a generate loop from the first loop instance.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prev_q <= '0;
        end else begin
          prev_q <= state;
        end
      end

      assign same_epoch = prev_q.started && state.started && (state.epoch == prev_q.epoch);

      a_durable_forward :
      assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
        same_epoch |-> pos_diff(
          state.durable, prev_q.durable, PASS
      ) >= 0);

      a_valid_from_forward :
      assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
        same_epoch |-> pos_diff(
          state.valid_from, prev_q.valid_from, PASS
      ) >= 0);

      a_valid_from_epoch :
      assert property (@(posedge clk) disable iff (!rst_n) state.started |-> pos_diff(
          state.valid_from, state.epoch, PASS
      ) >= 0);

      a_durable_epoch :
      assert property (@(posedge clk) disable iff (!rst_n) state.started |-> pos_diff(
          state.durable, state.epoch, PASS
      ) >= 0);
    end
  end

endmodule
