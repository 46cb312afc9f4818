// Ring writer testbench at 1,024 channels

module mfrb_ringwr_tb;
  import mfrb_pkg::*;

  localparam int unsigned SAMPLE_BYTES = NUM_CHANNELS;
  localparam int unsigned SAMPLE_BEATS = SAMPLE_BYTES / MEM_BEAT_BYTES;
  localparam int unsigned LANE_BEATS = NUM_CHANNELS / FE_LANES;
  localparam int unsigned PAGE_BEATS = 4096 / MEM_BEAT_BYTES;
  localparam int unsigned NUM_RINGS = NUM_PASSES * NUM_BEAMS;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned DRAIN_CYCLES = 400000;

  // An offered beat may wait for at most one spectrum time of the front end
  localparam int unsigned WAIT_LIMIT = LANE_BEATS;

  typedef enum int {
    KIND_LIVE,
    KIND_FILL
  } kind_e;

  // Reference of one ring, from the input ring layout and position rules
  class Ring;
    int unsigned pass;
    int unsigned beam;
    longint unsigned depth;
    longint unsigned range;
    longint unsigned base;
    bit started;
    longint unsigned epoch;
    longint unsigned next;
    longint unsigned checked_to;
    int unsigned skipped;

    // Samples of the current epoch and the progress of their writes
    kind_e kind[longint unsigned];
    bit [SAMPLE_BEATS-1:0] sent[longint unsigned];
    bit [SAMPLE_BEATS-1:0] acked[longint unsigned];
    bit offered[longint unsigned];
    bit newest_any_valid;
    longint unsigned newest_any;

    // Unwritten samples of earlier epochs. The writer takes a resync from its
    // input buffer only after the old epoch's writes, so they are still matched
    // until it publishes the generation of every resync offered.
    kind_e old_kind[longint unsigned];
    bit [SAMPLE_BEATS-1:0] old_sent[longint unsigned];
    int unsigned resyncs;
    int unsigned generations;
    bit generation;

    // Newest sample of every slot, and whether its bytes are certain
    longint unsigned slot_seq[longint unsigned];
    kind_e slot_kind[longint unsigned];
    bit slot_certain[longint unsigned];

    function new(int unsigned pass, int unsigned beam, longint unsigned base);
      this.pass = pass;
      this.beam = beam;
      this.depth = (pass == 0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
      this.range = 64'(1) << (SEQ_W - pass);
      this.base = base + longint'(beam) * this.depth * SAMPLE_BEATS;
      this.started = 1'b0;
      this.skipped = 0;
      this.newest_any_valid = 1'b0;
      this.resyncs = 0;
      this.generations = 0;
      this.generation = 1'b0;
    endfunction

    function longint unsigned slot_of(longint unsigned seq);
      return seq % depth;
    endfunction

    // Positions of the pass as the writer holds them, and back near the epoch
    function longint unsigned wrap(longint unsigned seq);
      return seq % range;
    endfunction

    function longint unsigned unwrap(longint unsigned seq);
      return epoch + (seq + range - wrap(epoch)) % range;
    endfunction

    // Address of one beat of a sample, in 64-byte beats
    function longint unsigned beat_addr(longint unsigned seq, int unsigned index);
      return base + slot_of(seq) * SAMPLE_BEATS + longint'(index);
    endfunction

    function void accept_resync(longint unsigned seq);
      skipped += count_skipped();
      foreach (kind[old]) begin
        if (sent[old] != '1) begin
          old_kind[old] = kind[old];
          old_sent[old] = sent[old];
        end
      end
      resyncs++;
      started = 1'b1;
      epoch = seq;
      next = seq;
      checked_to = seq;
      kind.delete();
      sent.delete();
      acked.delete();
      offered.delete();
      newest_any_valid = 1'b0;

      // A fill of the old epoch may have been cut short
      foreach (slot_kind[slot]) begin
        if (slot_kind[slot] == KIND_FILL) slot_certain[slot] = 1'b0;
      end
    endfunction

    function void accept_sample(longint unsigned seq, kind_e sample_kind);
      kind[seq] = sample_kind;
      sent[seq] = '0;
      acked[seq] = '0;
      slot_seq[slot_of(seq)] = seq;
      slot_kind[slot_of(seq)] = sample_kind;
      slot_certain[slot_of(seq)] = 1'b1;
      next = seq + 1;
    endfunction

    // Fill samples of the epoch never written because a newer sample took the slot
    function int unsigned count_skipped();
      int unsigned count;
      count = 0;
      foreach (kind[seq]) begin
        if (kind[seq] == KIND_FILL && sent[seq] == '0 && newest_offered(seq) != seq) count++;
      end
      return count;
    endfunction

    // Forget every epoch after a search clear. Writes that the clear cut short
    // leave their slots uncertain.
    function void clear();
      started = 1'b0;
      kind.delete();
      sent.delete();
      acked.delete();
      offered.delete();
      old_kind.delete();
      old_sent.delete();
      newest_any_valid = 1'b0;
      resyncs = 0;
      generations = 0;
      generation = 1'b0;
      foreach (slot_certain[slot]) slot_certain[slot] = 1'b0;
    endfunction

    // Newest sample offered in the slot of a sample
    function longint unsigned newest_offered(longint unsigned seq);
      longint unsigned newest;
      newest = seq;
      for (longint unsigned newer = seq + depth; newer < next; newer += depth) begin
        if (offered.exists(newer)) newest = newer;
      end
      return newest;
    endfunction

    // Written in full, or its slot given up to a sample offered a ring depth or more later
    function bit complete(longint unsigned seq);
      if (acked.exists(seq) && (acked[seq] == '1)) return 1'b1;
      return newest_any_valid && (newest_any >= seq + depth);
    endfunction
  endclass

  // Beat accepted by the memory model, for completion order
  typedef struct {
    int ring;
    longint unsigned seq;
    int unsigned index;
    bit mark;
    bit retired;
  } written_t;

  // Full-rate gap reported to the trial unit
  typedef struct {
    int unsigned beam;
    longint unsigned seq;
    longint unsigned next;
  } gap_t;

  logic clk;
  logic rst_n;
  logic ctrl_all_halt;
  logic ctrl_all_clear;
  logic [PAGE_W-1:0] hist_base;
  logic [PAGE_W-1:0] p1_base;
  logic [PAGE_W-1:0] p2_base;
  logic [NUM_PASSES-1:0] dec_rw_valid;
  dec_beat_t [NUM_PASSES-1:0] dec_rw_beat;
  logic [NUM_PASSES-1:0] rw_dec_ready;
  logic rw_mm_wr_valid;
  mm_wr_beat_t rw_mm_wr_beat;
  logic rw_mm_wr_fill;
  logic mm_rw_wr_ready;
  logic mm_rw_wr_done;
  logic mm_rw_wr_done_err;
  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] rd_rw_oldest_valid;
  logic rw_trl_gap_valid;
  logic [BEAM_W-1:0] rw_trl_gap_beam;
  logic [SEQ_W-1:0] rw_trl_gap_seq;
  logic [SEQ_W-1:0] rw_trl_gap_next;
  logic rw_ctrl_overrun;
  logic rw_ctrl_idle;

  logic drive_valid[NUM_PASSES];
  dec_beat_t drive_beat[NUM_PASSES];

  Ring rings[NUM_RINGS];
  logic [AXI_DATA_W-1:0] memory[longint unsigned];
  written_t written[$];
  int unsigned marks_due[$];
  gap_t gaps[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;
  int unsigned items;
  bit wrap_mode;
  string test_case;
  bit pass_done[NUM_PASSES];

  // Full-rate start of the directed cases. Every pass starts at its own
  // position of the same sample, as the decimators deliver it, because the
  // writer holds a pass that runs far ahead of another pass of its beam.
  longint unsigned start_seq;

  // Pressure on the memory side, changed in phases
  int unsigned ready_percent;
  int unsigned delay_max;
  int unsigned stall_left;
  int unsigned phase_left;

  // Figures of the run
  int unsigned live_samples;
  int unsigned fill_samples;
  int unsigned gap_items;
  int unsigned resync_items;
  int unsigned later_beats;
  int unsigned held_beats;
  int unsigned fill_beats;
  int unsigned live_during_fill;
  int unsigned stall_cycles;
  int unsigned marks_peak;
  int unsigned slots_reused;
  int unsigned fill_skipped;
  longint unsigned bytes_checked;
  int unsigned wait_now[NUM_PASSES];
  bit wait_bounded;
  int unsigned third_gaps;
  int unsigned late_gaps;
  int unsigned queued_gaps[NUM_PASSES];
  bit queue_filled[NUM_PASSES];
  bit wait_open[NUM_PASSES];
  int unsigned full_wait[NUM_PASSES];
  int unsigned wait_peak[NUM_PASSES];
  int unsigned open_cycles;
  int unsigned open_beats;
  int unsigned run_now;
  int unsigned run_peak;
  bit reader_mode;
  int unsigned overruns;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ring writer under test
  mfrb_ring_writer u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_halt     (ctrl_all_halt),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_rw_hist_base (hist_base),
    .ctrl_rw_p1_base   (p1_base),
    .ctrl_rw_p2_base   (p2_base),
    .dec_rw_valid      (dec_rw_valid),
    .dec_rw_beat       (dec_rw_beat),
    .rw_dec_ready      (rw_dec_ready),
    .rw_mm_wr_valid    (rw_mm_wr_valid),
    .rw_mm_wr_beat     (rw_mm_wr_beat),
    .rw_mm_wr_fill     (rw_mm_wr_fill),
    .mm_rw_wr_ready    (mm_rw_wr_ready),
    .mm_rw_wr_done     (mm_rw_wr_done),
    .mm_rw_wr_done_err (mm_rw_wr_done_err),
    .rw_all_ring_state (rw_all_ring_state),
    .rd_rw_oldest      (rd_rw_oldest),
    .rd_rw_oldest_valid(rd_rw_oldest_valid),
    .rw_trl_gap_valid  (rw_trl_gap_valid),
    .rw_trl_gap_beam   (rw_trl_gap_beam),
    .rw_trl_gap_seq    (rw_trl_gap_seq),
    .rw_trl_gap_next   (rw_trl_gap_next),
    .rw_ctrl_overrun   (rw_ctrl_overrun),
    .rw_ctrl_idle      (rw_ctrl_idle)
  );

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_drive
    assign dec_rw_valid[pass] = drive_valid[pass];
    assign dec_rw_beat[pass]  = drive_beat[pass];
  end

  // Note an error, the first few in full
  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ringwr: cycle %0d: %s", cycle, text);
  endfunction

  // Byte of channel c of a live sample, never zero so that a fill shows
  function automatic logic [7:0] live_byte(int unsigned pass, int unsigned beam,
                                           longint unsigned seq, int unsigned channel);
    logic [63:0] mix;
    mix = {seq[47:0], 16'(channel)} ^ (64'(pass) << 62) ^ (64'(beam) << 56);
    mix = mix ^ (mix >> 33);
    mix = mix * 64'hFF51AFD7ED558CCD;
    mix = mix ^ (mix >> 33);
    mix = mix * 64'hC4CEB9FE1A85EC53;
    mix = mix ^ (mix >> 33);
    return {mix[7:1], 1'b1};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] live_beat(Ring ring, longint unsigned seq,
                                                      int unsigned index);
    logic [AXI_DATA_W-1:0] data;
    for (int unsigned b = 0; b < MEM_BEAT_BYTES; b++) begin
      data[8*b+:8] = live_byte(ring.pass, ring.beam, seq, index * MEM_BEAT_BYTES + b);
    end
    return data;
  endfunction

  function automatic int ring_index(int unsigned pass, int unsigned beam);
    return int'(pass * NUM_BEAMS + beam);
  endfunction

  // Ring, slot and beat of a write address, or -1 outside every ring
  function automatic int decode_addr(longint unsigned addr, output longint unsigned slot,
                                     output int unsigned index);
    for (int r = 0; r < NUM_RINGS; r++) begin
      longint unsigned size;
      size = rings[r].depth * SAMPLE_BEATS;
      if (addr >= rings[r].base && addr < rings[r].base + size) begin
        slot  = (addr - rings[r].base) / SAMPLE_BEATS;
        index = int'((addr - rings[r].base) % SAMPLE_BEATS);
        return r;
      end
    end
    slot  = 0;
    index = 0;
    return -1;
  endfunction

  // Sample of the current epoch that a beat writes, or 0 with found clear. Zero
  // beats of one slot are told apart by the samples offered since.
  function automatic longint unsigned match_sample(Ring ring, longint unsigned slot,
                                                   int unsigned index, bit fill,
                                                   logic [AXI_DATA_W-1:0] data, output bit found,
                                                   output bit retired);
    longint unsigned first;
    found   = 1'b0;
    retired = 1'b0;

    // Try the earlier epochs first, whose writes all come before the current one's
    foreach (ring.old_kind[seq]) begin
      if (ring.slot_of(seq) != slot) continue;
      if ((fill && ring.old_kind[seq] == KIND_FILL && data == '0 && !ring.old_sent[seq][index]) ||
          (!fill && ring.old_kind[seq] == KIND_LIVE && data == live_beat(ring, seq, index))) begin
        found   = 1'b1;
        retired = 1'b1;
        return seq;
      end
    end

    if (!ring.started || ring.next == ring.epoch) return 0;
    first = ring.epoch + ((slot + ring.depth - ring.slot_of(ring.epoch)) % ring.depth);
    for (longint unsigned seq = first; seq < ring.next; seq += ring.depth) begin
      bit taken;
      if (!ring.kind.exists(seq)) continue;

      // A fill never lands on a slot that a newer sample has taken, nor writes a
      // sample that a sample a ring depth later has already passed
      taken = ring.newest_offered(seq) != seq;
      if (fill && ring.newest_any_valid && ring.newest_any >= seq + ring.depth) continue;
      if (fill && ring.kind[seq] == KIND_FILL && data == '0 && !ring.sent[seq][index] && !taken) begin
        found = 1'b1;
        return seq;
      end
      if (!fill && ring.kind[seq] == KIND_LIVE && data == live_beat(ring, seq, index)) begin
        found = 1'b1;
        return seq;
      end
    end
    return 0;
  endfunction

  // Memory manager port: data, ready and completions
  always @(posedge clk) begin
    if (!rst_n) begin
      mm_rw_wr_ready <= 1'b0;
      mm_rw_wr_done  <= 1'b0;
    end else begin
      cycle++;

      // Note the first beat of a sample as it is offered
      if (rw_mm_wr_valid) begin
        longint unsigned slot;
        int unsigned index;
        int r;
        bit found;
        bit retired;
        longint unsigned seq;

        r = decode_addr(longint'(rw_mm_wr_beat.addr), slot, index);
        if (r >= 0 && index == 0) begin
          seq = match_sample(rings[r], slot, index, rw_mm_wr_fill, rw_mm_wr_beat.data, found,
                             retired);
          if (found && !retired) begin
            rings[r].offered[seq] = 1'b1;
            if (!rings[r].newest_any_valid || seq > rings[r].newest_any) rings[r].newest_any = seq;
            rings[r].newest_any_valid = 1'b1;
          end
        end
      end

      // Check and store an accepted beat
      if (rw_mm_wr_valid && mm_rw_wr_ready) begin
        longint unsigned slot;
        int unsigned index;
        int r;
        bit found;
        bit retired;
        longint unsigned seq;

        r = decode_addr(longint'(rw_mm_wr_beat.addr), slot, index);
        if (r < 0) begin
          fail($sformatf("write to beat address 0x%0h outside every ring", rw_mm_wr_beat.addr));
        end else begin
          seq = match_sample(rings[r], slot, index, rw_mm_wr_fill, rw_mm_wr_beat.data, found,
                             retired);
          if (!found) begin
            fail($sformatf(
                 "%s beat %0d of pass %0d beam %0d slot %0d matches no sample offered",
                 rw_mm_wr_fill ? "fill" : "live",
                 index,
                 rings[r].pass,
                 rings[r].beam,
                 slot
                 ));
          end else if (retired) begin
            rings[r].old_sent[seq][index] = 1'b1;
          end else begin
            if (rings[r].sent[seq][index]) begin
              fail($sformatf("beat %0d of sample %0d written twice", index, seq));
            end
            rings[r].sent[seq][index] = 1'b1;
          end
          if (rw_mm_wr_beat.strb != '1) fail("write without every byte strobe");
          if (index != 0) later_beats++;
          if (rw_mm_wr_fill) fill_beats++;
          written.push_back('{ring: r, seq: seq, index: index, mark: rw_mm_wr_beat.mark,
                              retired: retired});
        end
        memory[longint'(rw_mm_wr_beat.addr)] = rw_mm_wr_beat.data;
        if (rw_mm_wr_beat.mark) begin
          marks_due.push_back(cycle + $urandom_range(2, delay_max));
          if (marks_due.size() > marks_peak) marks_peak = marks_due.size();
        end
      end else if (rw_mm_wr_valid) begin
        held_beats++;
      end

      // Return one completion a cycle, in order, unless responses are stalled
      mm_rw_wr_done <= 1'b0;
      if (stall_left > 0) begin
        stall_left--;
        stall_cycles++;
      end else if (marks_due.size() > 0 && marks_due[0] <= cycle && $urandom_range(0, 3) != 0) begin
        void'(marks_due.pop_front());
        mm_rw_wr_done <= 1'b1;
        forever begin
          written_t beat;
          if (written.size() == 0) begin
            fail("completion without a marked beat");
            break;
          end
          beat = written.pop_front();
          if (!beat.retired && rings[beat.ring].acked.exists(beat.seq)) begin
            rings[beat.ring].acked[beat.seq][beat.index] = 1'b1;
          end
          if (beat.mark) break;
        end
      end

      // Change the pressure now and then
      if (phase_left == 0) begin
        case ($urandom_range(
            0, 4
        ))
          0: begin
            ready_percent = 100;
            delay_max = 8;
          end
          1: begin
            ready_percent = 90;
            delay_max = 60;
          end
          2: begin
            ready_percent = 50;
            delay_max = 200;
          end
          3: begin
            ready_percent = 15;
            delay_max = 40;
          end
          default: begin
            ready_percent = 80;
            delay_max = 30;
            stall_left = $urandom_range(1000, 9000);
          end
        endcase
        phase_left = $urandom_range(2000, 20000);
      end else begin
        phase_left--;
      end
      mm_rw_wr_ready <= $urandom_range(1, 100) <= ready_percent;
    end
  end

  // Measure the write rate while a fill is open and the memory side is ready
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.trk_fill_active != '0 && mm_rw_wr_ready) begin
        open_cycles++;
        if (rw_mm_wr_valid) open_beats++;
      end
      if (rw_mm_wr_valid && mm_rw_wr_ready) begin
        run_now++;
        if (run_now > run_peak) run_peak = run_now;
      end else begin
        run_now = 0;
      end
    end
  end

  // Forget the earlier epochs once the writer has taken every resync offered
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_state_t state;
        state = rw_all_ring_state[rings[r].beam][rings[r].pass];
        if (state.generation != rings[r].generation) begin
          rings[r].generation = state.generation;
          rings[r].generations++;
        end
        if (rings[r].generations == rings[r].resyncs && rings[r].old_kind.size() != 0) begin
          rings[r].old_kind.delete();
          rings[r].old_sent.delete();
        end
      end
    end
  end

  // Durable never covers a sample that is not complete
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_state_t state;
        longint unsigned durable;
        state = rw_all_ring_state[rings[r].beam][rings[r].pass];

        // Skip the cycles in which the positions still belong to the old epoch
        if (!rings[r].started || !state.started ||
            longint'(state.epoch) != rings[r].wrap(rings[r].epoch))
          continue;
        durable = rings[r].unwrap(longint'(state.durable));
        if (durable > rings[r].next) begin
          fail($sformatf(
               "durable %0d of pass %0d beam %0d is beyond the newest sample %0d",
               durable,
               rings[r].pass,
               rings[r].beam,
               rings[r].next
               ));
        end
        for (longint unsigned seq = rings[r].checked_to; seq < durable; seq++) begin
          if (!rings[r].complete(seq)) begin
            fail($sformatf(
                 "durable %0d of pass %0d beam %0d covers sample %0d before its response",
                 durable,
                 rings[r].pass,
                 rings[r].beam,
                 seq
                 ));
          end
        end
        if (durable > rings[r].checked_to) rings[r].checked_to = durable;
      end
    end
  end

  // Play a slow reader on every ring. It keeps the valid_from it last saw as
  // the oldest sample it needs and looks again after a random pause, so the
  // writer overruns it once the ring has wrapped.
  int unsigned reader_pause[NUM_RINGS];

  always @(posedge clk) begin
    if (!rst_n || !reader_mode) begin
      rd_rw_oldest <= '0;
      rd_rw_oldest_valid <= '0;
      for (int r = 0; r < NUM_RINGS; r++) reader_pause[r] = 0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_state_t state;
        state = rw_all_ring_state[rings[r].beam][rings[r].pass];
        if (reader_pause[r] > 0) begin
          reader_pause[r]--;
        end else begin
          rd_rw_oldest[rings[r].beam][rings[r].pass] <= state.valid_from;
          rd_rw_oldest_valid[rings[r].beam][rings[r].pass] <= state.started &&
              ($urandom_range(0, 7) != 0);
          reader_pause[r] = $urandom_range(100, 3000);
        end
      end
      if (rw_ctrl_overrun) overruns++;
    end
  end

  // Full-rate gaps reach the trial unit in the order they were accepted
  always @(posedge clk) begin
    if (rst_n && rw_trl_gap_valid) begin
      gap_t want;
      if (gaps.size() == 0) begin
        fail("gap report without a pass-0 gap");
      end else begin
        want = gaps.pop_front();
        if (int'(rw_trl_gap_beam) != int'(want.beam) || rw_trl_gap_seq != SEQ_W'(want.seq) ||
            rw_trl_gap_next != SEQ_W'(want.next)) begin
          fail($sformatf(
               "gap report beam %0d %0d to %0d, expected beam %0d %0d to %0d",
               rw_trl_gap_beam,
               rw_trl_gap_seq,
               rw_trl_gap_next,
               want.beam,
               SEQ_W'(want.seq),
               SEQ_W'(want.next)
               ));
        end
      end
    end
  end

  // Note the trackers that fill a gap handed over from their queue
  bit queue_fill_seen[NUM_RINGS];

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_fill_watch
    for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
      always @(posedge clk) begin
        if (!rst_n) begin
          queue_fill_seen[pass*NUM_BEAMS+beam] = 1'b0;
        end else if (u_dut.g_pass[pass].g_beam[beam].u_track.queue_fill_q) begin
          queue_fill_seen[pass*NUM_BEAMS+beam] = 1'b1;
        end
      end
    end
  end

  // Count the gaps sent to the overflow queues and note a full queue
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_queue_watch
    always @(posedge clk) begin
      if (rst_n && cycle > 8) begin
        if (u_dut.pack_gapq_push[pass]) queued_gaps[pass]++;
        if (!u_dut.gapq_pack_room[pass] && !queue_filled[pass]) begin
          queue_filled[pass] = 1'b1;
          wait_open[pass] = 1'b0;
          $display("ringwr: cycle %0d: pass %0d gap queue full after %0d gaps", cycle, pass,
                   queued_gaps[pass]);
        end
      end
    end
  end

  // Name an offered beat for the progress report
  function automatic string beat_name(dec_beat_t beat);
    if (!beat.is_desc) return "a data beat";
    case (beat.desc.kind)
      FE_GAP: return "a gap";
      FE_SPECTRUM: return "a spectrum";
      default: return "a resync";
    endcase
  endfunction

  // Measure the longest run of cycles in which an offered beat is held off
  always @(posedge clk) begin
    if (rst_n) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (drive_valid[pass] && !rw_dec_ready[pass] && !wait_open[pass]) full_wait[pass]++;
        if (drive_valid[pass] && !rw_dec_ready[pass] && wait_open[pass]) begin
          wait_now[pass]++;
          if (wait_now[pass] > wait_peak[pass]) wait_peak[pass] = wait_now[pass];
          if (wait_bounded && wait_now[pass] == WAIT_LIMIT + 1) begin
            $display("ringwr: cycle %0d: pass %0d holds off %s of beam %0d", cycle, pass,
                     beat_name(drive_beat[pass]), drive_beat[pass].desc.beam);
          end
        end else begin
          wait_now[pass] = 0;
        end
      end
    end
  end

  // Offer one beat and wait until it is taken
  task automatic offer(int unsigned pass, dec_beat_t beat);
    drive_valid[pass] <= 1'b1;
    drive_beat[pass]  <= beat;
    @(posedge clk);
    while (!rw_dec_ready[pass]) @(posedge clk);
  endtask

  task automatic idle(int unsigned pass, int unsigned cycles);
    drive_valid[pass] <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  function automatic dec_beat_t descriptor(int unsigned pass, fe_kind_e kind, int unsigned beam,
                                           longint unsigned seq, int unsigned count);
    dec_beat_t beat;
    beat = '0;
    beat.is_desc = 1'b1;
    beat.pass = PASS_W'(pass);
    beat.desc.kind = kind;
    beat.desc.beam = BEAM_W'(beam);
    beat.desc.seq = SEQ_W'(seq % (64'(1) << (SEQ_W - pass)));
    beat.desc.count = GAP_W'(count);
    return beat;
  endfunction

  // Gap lengths, the extremes included
  function automatic int unsigned gap_count(int unsigned pass);
    case ($urandom_range(
        0, 9
    ))
      0: return 1;
      1: return 2;
      2: return GAP_MAX;
      3: return $urandom_range(GAP_MAX / 2, GAP_MAX);
      4, 5: return $urandom_range(1, 16);
      default: return $urandom_range(1, (pass == 0) ? 300 : 120);
    endcase
  endfunction

  // Stream of one pass: beams interleaved, spectra, gaps and resyncs
  task automatic run_pass(int unsigned pass);
    longint unsigned next[NUM_BEAMS];
    bit started[NUM_BEAMS];
    int unsigned gap_again;

    for (int beam = 0; beam < NUM_BEAMS; beam++) started[beam] = 1'b0;
    gap_again = 0;
    for (int unsigned item = 0; item < items; item++) begin
      int unsigned beam;
      int unsigned pick;
      Ring ring;

      beam = (gap_again > 0) ? gap_again - 1 : $urandom_range(0, NUM_BEAMS - 1);
      ring = rings[ring_index(pass, beam)];
      pick = $urandom_range(0, 999);
      if (gap_again > 0) pick = ($urandom_range(0, 4) == 0) ? 0 : 10;
      gap_again = 0;

      if (!started[beam] || pick < 4) begin
        // Start or resynchronize, near the end of the ring on a first start
        longint unsigned seq;
        if (!started[beam] && wrap_mode) begin
          seq = ring.range - $urandom_range(1, 300);
        end else if (!started[beam]) begin
          seq = (longint'({$urandom, $urandom}) & 64'h00FF_FFFF_FFFF) / ring.depth * ring.depth;
          seq = seq + ring.depth - $urandom_range(1, 64);
        end else begin
          seq = next[beam] + $urandom_range(1, 3 * ring.depth);
        end
        offer(pass, descriptor(pass, FE_RESYNC, beam, seq, 0));
        ring.accept_resync(seq);
        resync_items++;
        started[beam] = 1'b1;
        next[beam] = seq;
      end else if (pick < 40) begin
        // Gap, sometimes followed at once by another gap or a resync of the same beam
        int unsigned count;
        count = gap_count(pass);
        offer(pass, descriptor(pass, FE_GAP, beam, next[beam], count));
        for (int unsigned k = 0; k < count; k++) begin
          if (ring.slot_seq.exists(ring.slot_of(next[beam] + k))) slots_reused++;
          ring.accept_sample(next[beam] + k, KIND_FILL);
        end
        if (pass == 0) gaps.push_back('{beam: beam, seq: next[beam], next: next[beam] + count});
        next[beam] += count;
        gap_items++;
        fill_samples += count;
        if ($urandom_range(0, 3) == 0) gap_again = beam + 1;
      end else begin
        // Spectrum, a descriptor and 256 beats of four channels
        longint unsigned seq;
        seq = next[beam];
        offer(pass, descriptor(pass, FE_SPECTRUM, beam, seq, 0));
        if (ring.slot_seq.exists(ring.slot_of(seq))) slots_reused++;
        ring.accept_sample(seq, KIND_LIVE);
        if (u_dut.trk_fill_active != '0) live_during_fill++;
        for (int unsigned lane_beat = 0; lane_beat < LANE_BEATS; lane_beat++) begin
          dec_beat_t beat;
          beat = '0;
          beat.pass = PASS_W'(pass);
          beat.last = lane_beat == LANE_BEATS - 1;
          for (int unsigned lane = 0; lane < FE_LANES; lane++) begin
            beat.sample[lane] = live_byte(pass, beam, seq, lane_beat * FE_LANES + lane);
          end
          if ($urandom_range(0, 63) == 0) idle(pass, $urandom_range(1, 4));
          offer(pass, beat);
        end
        next[beam] = seq + 1;
        live_samples++;
      end
      if ($urandom_range(0, 15) == 0) idle(pass, $urandom_range(1, 300));
      if (item % 500 == 499) $display("ringwr: pass %0d, %0d of %0d items", pass, item + 1, items);
    end
    idle(pass, 1);
    pass_done[pass] = 1'b1;
  endtask

  // Send one resync, gap or spectrum of a beam and record it in the reference
  task automatic send_resync(int unsigned pass, int unsigned beam, longint unsigned seq);
    offer(pass, descriptor(pass, FE_RESYNC, beam, seq, 0));
    rings[ring_index(pass, beam)].accept_resync(seq);
    resync_items++;
  endtask

  task automatic send_gap(int unsigned pass, int unsigned beam, int unsigned count);
    Ring ring;
    longint unsigned seq;
    ring = rings[ring_index(pass, beam)];
    seq  = ring.next;
    offer(pass, descriptor(pass, FE_GAP, beam, seq, count));
    for (int unsigned k = 0; k < count; k++) ring.accept_sample(seq + k, KIND_FILL);
    if (pass == 0) gaps.push_back('{beam: beam, seq: seq, next: seq + count});
    gap_items++;
    fill_samples += count;
  endtask

  task automatic send_spectrum(int unsigned pass, int unsigned beam);
    Ring ring;
    longint unsigned seq;
    ring = rings[ring_index(pass, beam)];
    seq  = ring.next;
    offer(pass, descriptor(pass, FE_SPECTRUM, beam, seq, 0));
    ring.accept_sample(seq, KIND_LIVE);
    if (u_dut.trk_fill_active != '0) live_during_fill++;
    for (int unsigned lane_beat = 0; lane_beat < LANE_BEATS; lane_beat++) begin
      dec_beat_t beat;
      beat = '0;
      beat.pass = PASS_W'(pass);
      beat.last = lane_beat == LANE_BEATS - 1;
      for (int unsigned lane = 0; lane < FE_LANES; lane++) begin
        beat.sample[lane] = live_byte(pass, beam, seq, lane_beat * FE_LANES + lane);
      end
      offer(pass, beat);
    end
    live_samples++;
  endtask

  // Beam 0 moves ahead after an outage of every beam, so beams 1 to 3 get a
  // lag fill and then a gap of their own, as ingest sends them. Beam 2 ends
  // up with more missing samples in a row than one fill may hold, and beams 1 and 3 take
  // short gaps later while their fills are still being written.
  task automatic run_lag_gap(int unsigned pass);
    longint unsigned first;
    int unsigned lag[NUM_BEAMS];
    int unsigned own[NUM_BEAMS];

    lag   = '{0, 745 >> pass, GAP_MAX >> pass, 600 >> pass};
    own   = '{0, 255 >> pass, 300 >> pass, 1};

    // Start every beam a few samples before the end of its ring
    first = start_seq >> pass;
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_resync(pass, beam, first);
    repeat (2) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end

    // Lag fills behind beam 0, then the own gap and spectrum of each beam
    send_spectrum(pass, 0);
    for (int unsigned beam = 1; beam < NUM_BEAMS; beam++) send_gap(pass, beam, lag[beam]);
    for (int unsigned beam = 1; beam < NUM_BEAMS; beam++) begin
      send_gap(pass, beam, own[beam]);
      send_spectrum(pass, beam);
    end
    $display("ringwr: pass %0d, lag fills and gaps of beams 1 to 3 taken", pass);

    // Keep every beam sending while the fills run
    for (int unsigned round = 0; round < 24; round++) begin
      if (round == 2) send_gap(pass, 1, 7);
      if (round == 4) begin
        send_gap(pass, 3, 5);
        send_gap(pass, 3, 6);
      end
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    $display("ringwr: pass %0d, stream done, longest wait %0d cycles", pass, wait_peak[pass]);
    pass_done[pass] = 1'b1;
  endtask

  // Every beam holds a long fill and a pending gap with a spectrum after it
  // when it loses a third stretch of samples, as after an outage of every beam
  // and two short losses that follow it
  task automatic run_third_gap(int unsigned pass);
    longint unsigned first;

    // Start every beam a few samples before the end of its ring
    first = start_seq >> pass;
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_resync(pass, beam, first);
    repeat (2) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end

    // Long fills, then a short gap of every beam with spectra on both sides
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_gap(pass, beam, GAP_MAX >> pass);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      send_gap(pass, beam, 4);
      send_spectrum(pass, beam);
    end

    // Lose a third stretch in every beam while the long fills still run
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      if (!u_dut.trk_fill_active[ring_index(pass, beam)]) begin
        fail($sformatf("pass %0d beam %0d finished its first fill before the third gap", pass,
                       beam));
      end
      send_gap(pass, beam, 3);
      third_gaps++;

      // Continue the newest gap of beam 0 while every entry is in use
      if (beam == 0) send_gap(pass, beam, 2);
      send_spectrum(pass, beam);
    end
    $display("ringwr: pass %0d, third gaps of every beam taken", pass);

    // Keep every beam sending while the fills run
    for (int unsigned round = 0; round < 16; round++) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    $display("ringwr: pass %0d, stream done, longest wait %0d cycles", pass, wait_peak[pass]);
    pass_done[pass] = 1'b1;
  endtask

  // Start every beam of a pass and give it a long fill and two pending gaps,
  // each closed by a spectrum. Near the sequence wrap the long fill crosses it.
  task automatic start_long_fills(int unsigned pass, bit wrap);
    longint unsigned first;
    Ring ring;

    ring = rings[pass*NUM_BEAMS];
    if (wrap) begin
      first = ring.range - longint'(GAP_MAX >> pass) - 8;
    end else begin
      first = start_seq >> pass;
    end
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_resync(pass, beam, first);
    repeat (2) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_gap(pass, beam, GAP_MAX >> pass);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    for (int unsigned count = 4; count >= 3; count--) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
        send_gap(pass, beam, count);
        send_spectrum(pass, beam);
      end
    end
  endtask

  // Lose a fourth and a fifth stretch in every beam while the long fills
  // run. Both go to the overflow queue, and no offered beat may wait.
  task automatic run_queue_gaps(int unsigned pass, bit wrap);
    start_long_fills(pass, wrap);
    for (int unsigned count = 2; count >= 1; count--) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
        if (!u_dut.trk_fill_active[ring_index(pass, beam)]) begin
          fail($sformatf("pass %0d beam %0d finished its first fill before gap %0d", pass, beam,
                         6 - count));
        end
        send_gap(pass, beam, count);
        late_gaps++;
        send_spectrum(pass, beam);
      end
    end
    $display("ringwr: pass %0d, fourth and fifth gaps of every beam taken", pass);
    for (int unsigned round = 0; round < 16; round++) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    $display("ringwr: pass %0d, stream done, longest wait %0d cycles", pass, wait_peak[pass]);
    pass_done[pass] = 1'b1;
  endtask

  // Fill the queue of a pass with single-sample gaps of beam 0 that follow
  // one another, so that the packer must wait for room
  task automatic run_queue_full(int unsigned pass);
    start_long_fills(pass, 1'b0);
    for (int unsigned gap = 0; gap < GAP_QUEUE_DEPTH + 6; gap++) begin
      if (!queue_filled[pass]) late_gaps++;
      send_gap(pass, 0, 1);
    end
    wait_open[pass] = 1'b0;
    $display("ringwr: pass %0d, %0d single gaps of beam 0 taken", pass, GAP_QUEUE_DEPTH + 6);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    pass_done[pass] = 1'b1;
  endtask

  // Fill the queue of a pass with single-sample gaps of beam 0, then give
  // beam 1, which has no fill, a gap of its own. That gap fits its tracker and
  // must not wait for room in the full queue.
  task automatic run_queue_fit(int unsigned pass);
    longint unsigned first;
    int unsigned waited;

    first = start_seq >> pass;
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_resync(pass, beam, first);
    repeat (2) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end

    // Give beam 0 a long fill and two pending gaps, then fill the queue
    send_gap(pass, 0, GAP_MAX >> pass);
    send_spectrum(pass, 0);
    for (int unsigned count = 4; count >= 3; count--) begin
      send_gap(pass, 0, count);
      send_spectrum(pass, 0);
    end
    for (int unsigned gap = 0; gap < GAP_QUEUE_DEPTH + 1; gap++) send_gap(pass, 0, 1);
    idle(pass, 1);
    waited = 0;
    while (u_dut.gapq_pack_room[pass] && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail($sformatf("pass %0d gap queue never filled", pass));
    $display("ringwr: pass %0d, queue full after %0d single gaps of beam 0", pass,
             GAP_QUEUE_DEPTH + 1);

    // Send the gap of beam 1 and time it to its tracker
    send_gap(pass, 1, 5);
    idle(pass, 1);
    waited = 0;
    while (!(u_dut.pack_trk_gap[pass] && u_dut.pack_trk_beam[pass] == BEAM_W'(1)) &&
           waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited > 8) begin
      fail($sformatf("pass %0d gap of beam 1 reached its tracker after %0d cycles", pass, waited));
    end else if (u_dut.gapq_pack_room[pass]) begin
      fail($sformatf("pass %0d queue had room when the gap of beam 1 was taken", pass));
    end else if (u_dut.pack_trk_queue[pass]) begin
      fail($sformatf("pass %0d gap of beam 1 went to the queue", pass));
    end
    $display("ringwr: pass %0d, gap of beam 1 at its tracker %0d cycles after its offer", pass,
             waited);

    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    pass_done[pass] = 1'b1;
  endtask

  // Wait until a beam fills a gap from its queue, with the stream idle
  task automatic wait_queue_fill(int unsigned pass, int unsigned beam);
    int unsigned waited;
    idle(pass, 1);
    waited = 0;
    while (!queue_fill_seen[ring_index(pass, beam)] && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail($sformatf("pass %0d beam %0d never started a queued gap",
                                               pass, beam));
  endtask

  // Resynchronize beams that hold queued gaps. Beam 2 restarts while its
  // entries wait behind others and then queues gaps of its new epoch behind
  // them. Beam 1 restarts once a long queued gap of its own is being filled.
  task automatic run_queue_resync(int unsigned pass);
    Ring ring;

    start_long_fills(pass, 1'b0);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      send_gap(pass, beam, (beam == 1) ? (200 >> pass) : 2);
      send_spectrum(pass, beam);
    end
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      send_gap(pass, beam, 1);
      late_gaps++;
      send_spectrum(pass, beam);
    end

    // Restart beam 2 and queue new gaps behind its dropped ones
    ring = rings[ring_index(pass, 2)];
    send_resync(pass, 2, ring.next + 50);
    send_spectrum(pass, 2);
    send_gap(pass, 2, GAP_MAX >> pass);
    for (int unsigned count = 5; count >= 2; count--) begin
      send_spectrum(pass, 2);
      send_gap(pass, 2, count);
    end
    send_spectrum(pass, 2);
    $display("ringwr: pass %0d, beam 2 restarted with queued gaps", pass);

    // Restart beam 1 while its queued gap is written
    wait_queue_fill(pass, 1);
    ring = rings[ring_index(pass, 1)];
    send_resync(pass, 1, ring.next + 7);
    $display("ringwr: pass %0d, beam 1 restarted during a queued fill", pass);
    for (int unsigned round = 0; round < 8; round++) begin
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) send_spectrum(pass, beam);
    end
    idle(pass, 1);
    pass_done[pass] = 1'b1;
  endtask

  // Give beam 0 a fill, a spectrum and a second gap, then two more spectra. The
  // first fill is still open when the second gap arrives, so that gap waits
  // as pending with spectra on both sides of it.
  task automatic run_pending(int unsigned pass, int unsigned fill_count, int unsigned settle);
    send_gap(pass, 0, fill_count);
    idle(pass, settle);
    send_spectrum(pass, 0);
    send_gap(pass, 0, 2);
    send_spectrum(pass, 0);
    send_spectrum(pass, 0);
    idle(pass, 1);
  endtask

  // Halt with gaps still queued, clear as the control unit does, and forget
  // every epoch of the reference
  task automatic clear_search();
    int unsigned waited;
    int unsigned queued;

    queued = 0;
    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      queued += (u_dut.gapq_wr_empty[pass] == 1'b0) ? 1 : 0;
    end
    ctrl_all_halt <= 1'b1;
    @(posedge clk);
    waited = 0;
    while (!rw_ctrl_idle && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail("the writer never settled for the clear");

    // Let the drop empty the packers' sample FIFOs, which rw_ctrl_idle does
    // not count while halted and the clear does not reset
    repeat (2 * SAMPLE_BEATS + 8) @(posedge clk);
    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      queued += (u_dut.gapq_wr_empty[pass] == 1'b0) ? 1 : 0;
    end
    $display("ringwr: cycle %0d: clear with %0d queues holding gaps", cycle, queued);
    if (queued == 0) fail("no gap was queued at the clear");
    ctrl_all_clear <= 1'b1;
    @(posedge clk);
    ctrl_all_clear <= 1'b0;
    ctrl_all_halt  <= 1'b0;
    @(posedge clk);
    if (u_dut.gapq_wr_empty != '1) fail("a gap queue kept entries through the clear");
    if (u_dut.trk_fill_active != '0) fail("a fill stayed active through the clear");
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rw_all_ring_state[rings[r].beam][rings[r].pass].started) begin
        fail($sformatf("pass %0d beam %0d still started after the clear", rings[r].pass,
                       rings[r].beam));
      end
      rings[r].clear();
    end
    for (int pass = 0; pass < NUM_PASSES; pass++) pass_done[pass] = 1'b0;
  endtask

  // Wait until the writer has nothing left to do
  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while ((marks_due.size() > 0 || !rw_ctrl_idle || waited < 64) && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail("the writer did not drain");
  endtask

  // Compare every certain slot of every ring with the memory
  task automatic check_memory();
    for (int r = 0; r < NUM_RINGS; r++) begin
      Ring ring;
      ring = rings[r];
      foreach (ring.slot_seq[slot]) begin
        longint unsigned seq;
        if (!ring.slot_certain[slot]) continue;
        seq = ring.slot_seq[slot];
        for (int unsigned index = 0; index < SAMPLE_BEATS; index++) begin
          longint unsigned addr;
          logic [AXI_DATA_W-1:0] want;
          addr = ring.beat_addr(seq, index);
          want = (ring.slot_kind[slot] == KIND_LIVE) ? live_beat(ring, seq, index) : '0;
          if (!memory.exists(addr)) begin
            fail($sformatf(
                 "pass %0d beam %0d sample %0d beat %0d was never written",
                 ring.pass,
                 ring.beam,
                 seq,
                 index
                 ));
          end else if (memory[addr] != want) begin
            fail($sformatf(
                 "pass %0d beam %0d sample %0d beat %0d holds other bytes",
                 ring.pass,
                 ring.beam,
                 seq,
                 index
                 ));
          end
          bytes_checked += MEM_BEAT_BYTES;
        end
      end
    end
  endtask

  // Positions once everything has drained
  task automatic check_positions();
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_state_t state;
      longint unsigned valid_from;
      state = rw_all_ring_state[rings[r].beam][rings[r].pass];
      valid_from = (rings[r].next > rings[r].epoch + rings[r].depth) ?
          rings[r].next - rings[r].depth : rings[r].epoch;
      if (!state.started || longint'(state.epoch) != rings[r].wrap(rings[r].epoch) ||
          longint'(state.durable) != rings[r].wrap(rings[r].next) ||
          longint'(state.valid_from) != rings[r].wrap(valid_from)) begin
        fail($sformatf(
             "pass %0d beam %0d ends at epoch %0d durable %0d valid_from %0d, expected %0d %0d %0d",
             rings[r].pass,
             rings[r].beam,
             state.epoch,
             state.durable,
             state.valid_from,
             rings[r].wrap(rings[r].epoch),
             rings[r].wrap(rings[r].next),
             rings[r].wrap(valid_from)
             ));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("items=%d", items)) items = 2000;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    start_seq = (longint'({$urandom, $urandom}) & 64'h00FF_FFFF_FFFF) / HIST_DEPTH;
    start_seq = (start_seq + 1) * HIST_DEPTH - 80;
    wrap_mode = test_case == "wrap";
    reader_mode = test_case == "reader";
    if (wrap_mode || reader_mode) test_case = "random";
    overruns = 0;
    wait_bounded = (test_case == "lag_gap") || (test_case == "third_gap") ||
        (test_case == "queue_gaps") || (test_case == "queue_wrap") ||
        (test_case == "queue_full") || (test_case == "queue_fit") || (test_case == "queue_clear");
    third_gaps = 0;
    late_gaps = 0;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    ready_percent = 100;
    delay_max = 8;
    stall_left = 0;
    phase_left = 0;

    // Page bases of the three regions, apart and at random pages
    hist_base = PAGE_W'($urandom_range(0, 200) * 16384);
    p1_base = hist_base + PAGE_W'(NUM_BEAMS * HIST_DEPTH * SAMPLE_BYTES / 4096) +
        PAGE_W'($urandom_range(0, 4095));
    p2_base = p1_base + PAGE_W'(NUM_BEAMS * DEC_DEPTH * SAMPLE_BYTES / 4096) +
        PAGE_W'($urandom_range(0, 4095));
    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      longint unsigned region;
      region = (pass == 0) ? longint'(hist_base) : (pass == 1) ? longint'(p1_base) :
          longint'(p2_base);
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        rings[ring_index(pass, beam)] = new(pass, beam, region * PAGE_BEATS);
      end
      drive_valid[pass] = 1'b0;
      drive_beat[pass]  = '0;
      pass_done[pass]   = 1'b0;
      wait_now[pass]    = 0;
      wait_peak[pass]   = 0;
      queued_gaps[pass] = 0;
      queue_filled[pass] = 1'b0;
      wait_open[pass]   = 1'b1;
      full_wait[pass]   = 0;
    end
    open_cycles = 0;
    open_beats = 0;
    run_now = 0;
    run_peak = 0;
    $display("ringwr: %0d channels, %0d beats a sample, %0d beams, seed %0d, %0d items a pass, case %s%s%s",
             NUM_CHANNELS, SAMPLE_BEATS, NUM_BEAMS, seed, items, test_case,
             wrap_mode ? ", starting below the sequence wrap" : "",
             reader_mode ? ", with slow readers" : "");

    // Give the asynchronous reset an edge before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    ctrl_all_halt = 1'b0;
    ctrl_all_clear = 1'b0;
    mm_rw_wr_done_err = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test_case == "lag_gap") begin
      // Keep the memory side open, so that every wait comes from the writer
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_lag_gap(0);
        run_lag_gap(1);
        run_lag_gap(2);
      join

      // A long first fill that ends after the pending gap's spectra
      $display("ringwr: pending gaps behind a long fill");
      wait_idle();
      fork
        run_pending(0, 100, 1);
        run_pending(1, 100, 1);
        run_pending(2, 100, 1);
      join

      // A short first fill whose responses are held until every spectrum is written
      $display("ringwr: pending gaps behind a fill with held responses");
      wait_idle();
      stall_left = 4000;
      fork
        run_pending(0, 4, 100);
        run_pending(1, 4, 100);
        run_pending(2, 4, 100);
      join
    end else if (test_case == "third_gap") begin
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_third_gap(0);
        run_third_gap(1);
        run_third_gap(2);
      join
    end else if (test_case == "queue_gaps" || test_case == "queue_wrap") begin
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_queue_gaps(0, test_case == "queue_wrap");
        run_queue_gaps(1, test_case == "queue_wrap");
        run_queue_gaps(2, test_case == "queue_wrap");
      join
    end else if (test_case == "queue_full") begin
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_queue_full(0);
        run_queue_full(1);
        run_queue_full(2);
      join
    end else if (test_case == "queue_fit") begin
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_queue_fit(0);
        run_queue_fit(1);
        run_queue_fit(2);
      join
    end else if (test_case == "queue_resync") begin
      fork
        run_queue_resync(0);
        run_queue_resync(1);
        run_queue_resync(2);
      join
    end else if (test_case == "queue_clear") begin
      phase_left = DRAIN_CYCLES;
      ready_percent = 100;
      delay_max = 8;
      stall_left = 0;
      fork
        run_queue_gaps(0, 1'b0);
        run_queue_gaps(1, 1'b0);
        run_queue_gaps(2, 1'b0);
      join
      clear_search();
      fork
        run_queue_gaps(0, 1'b1);
        run_queue_gaps(1, 1'b1);
        run_queue_gaps(2, 1'b1);
      join
    end else if (test_case == "random") begin
      $display("ringwr: %0d items a pass", items);
      fork
        run_pass(0);
        run_pass(1);
        run_pass(2);
      join
    end else begin
      fail($sformatf("unknown case %s", test_case));
    end

    // Drain with an open memory side
    stall_left = 0;
    phase_left = DRAIN_CYCLES;
    ready_percent = 100;
    delay_max = 8;
    wait_idle();
    repeat (16) @(posedge clk);

    check_positions();
    check_memory();
    for (int r = 0; r < NUM_RINGS; r++) fill_skipped += rings[r].skipped + rings[r].count_skipped();
    if (gaps.size() != 0) fail($sformatf("%0d pass-0 gaps never reported", gaps.size()));
    if (written.size() != 0) fail($sformatf("%0d beats never completed", written.size()));
    if (reader_mode) begin
      $display("ringwr: %0d samples written over a slot that a reader still needed", overruns);
      if (overruns == 0) fail("no reader was overrun");
    end else if (rw_ctrl_overrun) begin
      fail("overrun without a reader");
    end

    $display("ringwr: %0d cycles, %0d live and %0d fill samples, %0d gaps, %0d resyncs", cycle,
             live_samples, fill_samples, gap_items, resync_items);
    $display("ringwr: %0d beats after the first of their sample, %0d fill beats, %0d held by ready",
             later_beats, fill_beats, held_beats);
    $display(
        "ringwr: %0d spectra taken during a fill, %0d stalled response cycles, %0d marks at most",
        live_during_fill, stall_cycles, marks_peak);
    $display(
        "ringwr: %0d ring slots reused, %0d fill samples skipped, %0d bytes compared at the end",
        slots_reused, fill_skipped, bytes_checked);
    if (open_cycles > 0) begin
      $display("ringwr: %0d beats in %0d ready cycles with a fill open, %0d.%03d a cycle",
               open_beats, open_cycles, open_beats / open_cycles,
               (open_beats % open_cycles) * 1000 / open_cycles);
    end
    $display("ringwr: %0d beats in the longest run of back-to-back writes", run_peak);
    if (wrap_mode) begin
      int unsigned crossed;
      crossed = 0;
      for (int r = 0; r < NUM_RINGS; r++) crossed += int'(rings[r].next > rings[r].range);
      $display("ringwr: %0d of %0d rings ran across the sequence wrap of their pass", crossed,
               NUM_RINGS);
      if (crossed != NUM_RINGS) fail("a ring never reached the sequence wrap");
    end
    if (test_case == "random" && (later_beats == 0 || fill_beats == 0 || live_during_fill == 0 ||
                                  marks_peak < 32 || held_beats == 0)) begin
      fail("the run missed a multi-beat write, a fill or back-pressure");
    end

    // Live writes wait for the fills below them, so no fill sample loses its slot
    if (fill_skipped != 0) fail($sformatf("%0d fill samples skipped", fill_skipped));

    // Check how long the input streams were held off
    if (wait_bounded) begin
      $display("ringwr: longest wait of an offered beat %0d, %0d and %0d cycles, limit %0d",
               wait_peak[0], wait_peak[1], wait_peak[2], WAIT_LIMIT);
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (wait_peak[pass] > WAIT_LIMIT) begin
          fail($sformatf("pass %0d held an offered beat for %0d cycles", pass, wait_peak[pass]));
        end
      end
      if (live_during_fill == 0 || fill_beats == 0)
        fail("the case wrote no spectrum during a fill");
      if (test_case == "third_gap" && third_gaps != NUM_PASSES * NUM_BEAMS)
        fail($sformatf("%0d third gaps taken", third_gaps));
    end
    if (test_case.substr(0, 4) == "queue") begin
      $display("ringwr: %0d, %0d and %0d gaps queued, %0d late gaps sent", queued_gaps[0],
               queued_gaps[1], queued_gaps[2], late_gaps);
      $display("ringwr: %0d, %0d and %0d cycles of waiting for room in a full queue",
               full_wait[0], full_wait[1], full_wait[2]);
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (queued_gaps[pass] < NUM_BEAMS) fail($sformatf("pass %0d queued %0d gaps", pass,
                                                          queued_gaps[pass]));
        if (((test_case == "queue_full") || (test_case == "queue_fit")) != queue_filled[pass]) begin
          fail($sformatf("pass %0d queue %s full", pass, queue_filled[pass] ? "was" : "never"));
        end
        if (test_case == "queue_full" && full_wait[pass] == 0) begin
          fail($sformatf("pass %0d never waited for room in its queue", pass));
        end
      end
    end
    if (errors == 0) begin
      $display("ringwr: PASS");
    end else begin
      $display("ringwr: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
