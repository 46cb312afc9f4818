// Ring writer checker

module mfrb_ring_writer_chk
  import mfrb_pkg::*;
(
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
  input logic                                                     fill_iss_valid,
  input logic        [PASS_W+BEAM_W-1:0]                          fill_iss_entry,
  input logic        [      SEQ_W-1:0]                            fill_iss_seq,
  input logic                                                     iss_fill_take,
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
  localparam int unsigned HOLD_MARGIN = 2 * BLOCK_LEN + mfrb_fdmt_tab_pkg::INPUT_OVERLAP;

  // Sample of the checker's own record, in the era of its beam and pass. The
  // era counts the resyncs taken at the input since the last clear.
  typedef struct {
    int beam;
    logic [SEQ_W-1:0] seq;
    int era;
  } live_t;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    int left;
    int era;
  } run_t;

  typedef struct {
    int entry;
    logic [SEQ_W-1:0] seq;
    int era;
  } mark_t;

  typedef struct {
    int beam;
    logic [SEQ_W-1:0] seq;
    logic [GAP_W-1:0] count;
  } queued_t;

  logic                              mm_fire;

  live_t                             live_q            [ NUM_PASSES] [$];
  int                                live_index        [ NUM_PASSES];
  run_t                              fill_runs         [NUM_ENTRIES] [$];
  int                                fill_index        [NUM_ENTRIES];
  int                                era_in            [NUM_ENTRIES];
  int                                era_out           [NUM_ENTRIES];
  bit                                generation_seen   [NUM_ENTRIES];
  mark_t                             marks             [          $];
  bit                                incomplete        [NUM_ENTRIES] [longint];
  logic            [      SEQ_W-1:0] epoch_of          [NUM_ENTRIES];
  logic            [NUM_ENTRIES-1:0] durable_ok;
  int                                done_without_mark;
  logic                              addr_ok_q;
  logic                              mark_ok_q;
  logic                              slot_ok_q;
  logic                              cover_ok_q;
  logic                              margin_ok_q;
  logic                              fill_ok_q;
  queued_t                           queued            [ NUM_PASSES] [$];
  logic            [ NUM_PASSES-1:0] queue_ok;
  int                                queue_level_q     [ NUM_PASSES];
  logic                              room_known_q;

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

  function automatic longint unsigned depth_of(int pass);
    return (pass == 0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
  endfunction

  function automatic longint unsigned region_of(int pass);
    case (pass)
      0: return longint'(ctrl_rw_hist_base) << PAGE_SHIFT;
      1: return longint'(ctrl_rw_p1_base) << PAGE_SHIFT;
      default: return longint'(ctrl_rw_p2_base) << PAGE_SHIFT;
    endcase
  endfunction

  // Beat address of a sample, from the input ring layout
  function automatic longint unsigned beat_addr(int pass, int beam, logic [SEQ_W-1:0] seq,
                                                int index);
    return region_of(pass) + (longint'(beam) * depth_of(pass) + longint'(seq) % depth_of(pass)) *
        SPEC_BEATS + longint'(index);
  endfunction

  assign mm_fire = rw_mm_wr_valid && mm_rw_wr_ready;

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

  // Check the beats against the checker's record, one cycle late
  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n) addr_ok_q);

  a_mark_last :
  assert property (@(posedge clk) disable iff (!rst_n) mark_ok_q);

  a_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mm_fire |-> &rw_mm_wr_beat.strb);

  a_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok_q);

  a_valid_from_cover :
  assert property (@(posedge clk) disable iff (!rst_n) cover_ok_q);

  a_live_margin :
  assert property (@(posedge clk) disable iff (!rst_n) margin_ok_q);

  a_fill_current :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ok_q);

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

  // Check durable against the set as it stood, then update the record. Both
  // are done in one block so that a sample taken in this cycle is never
  // compared with positions that still belong to the previous epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      marks.delete();
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        live_q[pass].delete();
        live_index[pass] = 0;
      end
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        incomplete[entry].delete();
        fill_runs[entry].delete();
        fill_index[entry] = 0;
        epoch_of[entry] = '0;
        era_in[entry] = 0;
        era_out[entry] = 0;
        generation_seen[entry] = 1'b0;
      end
      done_without_mark <= 0;
      durable_ok <= '1;
      addr_ok_q <= 1'b1;
      mark_ok_q <= 1'b1;
      slot_ok_q <= 1'b1;
      cover_ok_q <= 1'b1;
      margin_ok_q <= 1'b1;
      fill_ok_q <= 1'b1;
    end else begin
      // Durable never passes a sample that is not complete
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        for (int beam = 0; beam < NUM_BEAMS; beam++) begin
          int entry;
          longint lowest;
          longint durable;
          bit found;
          ring_state_t state;

          entry = entry_of(pass, beam);
          state = rw_all_ring_state[beam][pass];
          durable = epoch_key(entry, state.durable);
          durable_ok[entry] <= 1'b1;

          // Wait until the tracker has taken every resync of the record
          found = incomplete[entry].first(lowest) == 1;
          if (found && (era_out[entry] == era_in[entry]) && (state.epoch == epoch_of[entry])) begin
            durable_ok[entry] <= durable <= lowest;
            if (durable > lowest) begin
              $display("%t durable %0d of beam %0d pass %0d passes incomplete sample %0d", $time,
                       state.durable, beam, pass, pass_wrap(
                       epoch_of[entry] + SEQ_W'(lowest), PASS_W'(pass)));
            end
          end
        end
      end

      // Close an era when its tracker publishes the next generation. Every
      // write of the old era has completed by then, so its fills left
      // unwritten were cut short by the resync.
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        ring_state_t state;

        state = rw_all_ring_state[entry%NUM_BEAMS][entry/NUM_BEAMS];
        if (state.generation != generation_seen[entry]) begin
          generation_seen[entry] = state.generation;
          era_out[entry]++;
          while ((fill_runs[entry].size() != 0) && (fill_runs[entry][0].era < era_out[entry])) begin
            void'(fill_runs[entry].pop_front());
            fill_index[entry] = 0;
          end
        end
      end

      // Find the sample of the beat from its ring region and the record
      addr_ok_q <= 1'b1;
      mark_ok_q <= 1'b1;
      slot_ok_q <= 1'b1;
      cover_ok_q <= 1'b1;
      margin_ok_q <= 1'b1;
      fill_ok_q <= 1'b1;
      if (mm_fire) begin
        longint unsigned addr;
        longint unsigned depth;
        longint unsigned offset;
        int pass;
        int beam;
        int entry;
        int index;
        int era;
        bit known;
        logic [SEQ_W-1:0] seq;
        ring_state_t state;

        addr = longint'(rw_mm_wr_beat.addr);
        pass = -1;
        for (int candidate = NUM_PASSES - 1; candidate >= 0; candidate--) begin
          depth = depth_of(candidate);
          if ((addr >= region_of(candidate)) &&
              (addr < region_of(candidate) + NUM_BEAMS * depth * SPEC_BEATS)) begin
            pass = candidate;
          end
        end
        known = 1'b0;
        beam = 0;
        seq = '0;
        index = 0;
        era = 0;
        if (pass < 0) begin
          $display("%t ring write at beat address %0h outside every ring", $time, addr);
        end else begin
          depth  = depth_of(pass);
          offset = addr - region_of(pass);
          beam   = int'(offset / (depth * SPEC_BEATS));
          entry  = entry_of(pass, beam);
          if (!rw_mm_wr_fill) begin
            // Live samples of a pass leave in the order they came in
            if (live_q[pass].size() == 0) begin
              $display("%t live write to pass %0d with no spectrum taken", $time, pass);
            end else begin
              known = 1'b1;
              beam  = live_q[pass][0].beam;
              seq   = live_q[pass][0].seq;
              era   = live_q[pass][0].era;
              index = live_index[pass];
              if (index == SPEC_BEATS - 1) begin
                void'(live_q[pass].pop_front());
                live_index[pass] = 0;
              end else begin
                live_index[pass]++;
              end
            end
          end else begin
            // Fill samples of a beam and pass leave in the order of their gaps
            if (fill_runs[entry].size() == 0 || fill_runs[entry][0].era != era_out[entry]) begin
              $display("%t fill write to beam %0d pass %0d with no gap pending", $time, beam, pass);
            end else begin
              known = 1'b1;
              seq   = fill_runs[entry][0].seq;
              era   = fill_runs[entry][0].era;
              index = fill_index[entry];
              if (index == SPEC_BEATS - 1) begin
                fill_index[entry] = 0;
                fill_runs[entry][0].seq = pass_wrap(seq + 1'b1, PASS_W'(pass));
                fill_runs[entry][0].left--;
                if (fill_runs[entry][0].left == 0) void'(fill_runs[entry].pop_front());
              end else begin
                fill_index[entry]++;
              end
            end
          end
        end

        if (!known) begin
          addr_ok_q <= 1'b0;
        end else begin
          longint signed old_sample;

          entry = entry_of(pass, beam);
          state = rw_all_ring_state[beam][pass];
          old_sample = longint'(seq) - longint'(depth);

          // Every write lands in its own ring, at the slot of its sample
          if (addr != beat_addr(pass, beam, seq, index)) begin
            addr_ok_q <= 1'b0;
            $display("%t ring write at %0h, expected beat %0d of sample %0d of beam %0d pass %0d at %0h",
                     $time, addr, index, seq, beam, pass, beat_addr(pass, beam, seq, index));
          end
          mark_ok_q <= rw_mm_wr_beat.mark == (index == SPEC_BEATS - 1);

          // The slot's old sample is below valid_from, or no reader needs it
          if (rd_rw_oldest_valid[beam][pass] &&
              (pos_diff(SEQ_W'(old_sample), rd_rw_oldest[beam][pass], PASS_W'(pass)) >= 0) &&
              (pos_diff(SEQ_W'(old_sample), state.valid_from, PASS_W'(pass)) >= 0)) begin
            slot_ok_q <= 1'b0;
          end
          cover_ok_q <= pos_diff(seq, state.valid_from, PASS_W'(pass)) < longint'(depth);

          // A live sample takes valid_from no closer than two blocks and the
          // input overlap, less one, below durable, so a reader that waits on
          // durable never loses a sample to it
          if (!rw_mm_wr_fill && (index == 0)) begin
            margin_ok_q <= pos_diff(state.durable, SEQ_W'(old_sample + 1), PASS_W'(pass)) >=
                longint'(HOLD_MARGIN) - 1;
          end

          // A fill beat never lands on a slot that a newer sample has taken
          if (rw_mm_wr_fill) begin
            fill_ok_q <= pos_diff(seq, state.valid_from, PASS_W'(pass)) >= 0;
          end

          if (rw_mm_wr_beat.mark) begin
            marks.push_back('{entry: entry, seq: seq, era: era});
          end
        end
      end

      if (mm_rw_wr_done) begin
        if (marks.size() == 0) begin
          done_without_mark <= done_without_mark + 1;
        end else begin
          mark_t head;

          head = marks.pop_front();
          if (head.era == era_in[head.entry]) begin
            incomplete[head.entry].delete(epoch_key(head.entry, head.seq));
          end
        end
      end

      // Record every item that the ring writer takes from the decimators
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        fe_desc_t desc;
        int entry;

        desc  = dec_rw_beat[pass].desc;
        entry = entry_of(pass, int'(desc.beam));
        if (dec_rw_valid[pass] && rw_dec_ready[pass] && dec_rw_beat[pass].is_desc) begin
          case (desc.kind)
            FE_RESYNC: begin
              era_in[entry]++;
              incomplete[entry].delete();
              epoch_of[entry] = desc.seq;
            end
            FE_GAP: begin
              fill_runs[entry].push_back('{seq: desc.seq, left: int'(desc.count),
                                          era: era_in[entry]});
              for (int sample = 0; sample < int'(desc.count); sample++) begin
                incomplete[entry][epoch_key(entry, desc.seq+SEQ_W'(sample))] = 1'b1;
              end
            end
            default: begin
              live_q[pass].push_back('{beam: int'(desc.beam), seq: desc.seq, era: era_in[entry]});
              incomplete[entry][epoch_key(entry, desc.seq)] = 1'b1;
            end
          endcase
        end
      end
    end
  end

  // Every queued gap leaves its queue once, in the order it came
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        queued[pass].delete();
        queue_level_q[pass] <= 0;
      end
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
        queue_level_q[pass] <= queued[pass].size();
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
      room_known_q <= 1'b0;
    end else begin
      room_q <= gapq_pack_room;
      room_known_q <= 1'b1;
    end
  end

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_queue
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) pack_gapq_push[pass] |-> room_q[pass]);

    // A queue holds GAP_QUEUE_DEPTH gaps in its RAM and one more in its head
    // or hand-over register, and offers room until both are taken. The room
    // flag comes up one cycle after reset.
    a_queue_level :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      room_known_q |-> gapq_pack_room[pass] == (queue_level_q[pass] <= int'(GAP_QUEUE_DEPTH)));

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
