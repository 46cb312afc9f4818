// Cluster unit testbench

module mfrb_cluster_tb;

  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;

  localparam logic [SEQ_W-1:0] TIME_BASE = SEQ_W'(64'h20_0000);

  // Start the wrap test low enough that every beam crosses 2^48
  localparam logic [SEQ_W-1:0] WRAP_BASE = SEQ_W'(-64'sd4096);

  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MEMBERS_LIMIT = 65535;

  typedef enum int {
    REC_CAND,
    REC_TRIG,
    REC_CLEAR
  } kind_e;

  // One record of the unit, as the tests compare it
  typedef struct {
    kind_e           kind;
    int unsigned     beam;
    logic [SEQ_W-1:0] peak;
    int unsigned     dm;
    int unsigned     width;
    int unsigned     snr;
    int unsigned     members;
    int unsigned     flags;
    int unsigned     passes;
    int unsigned     dm_min;
    int unsigned     dm_max;
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] last;
    int unsigned     epoch_count;
    bit              old_epoch;
  } record_t;

  // Reference cluster entry
  typedef struct {
    bit              valid;
    bit              closed;
    bit              window;
    bit              triggered;
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] last;
    logic [SEQ_W-1:0] peak_time;
    int unsigned     peak_dm;
    int unsigned     peak_width;
    int unsigned     peak_snr;
    bit              peak_trig;
    int unsigned     dm_min;
    int unsigned     dm_max;
    int unsigned     x_min;
    int unsigned     x_max;
    int unsigned     members;
    int unsigned     passes;
  } entry_t;

  // Settings of the tests
  typedef struct {
    int unsigned time_link;
    int unsigned dm_link;
    int unsigned width_link;
    int unsigned max_window;
    int unsigned trig_thresh;
  } settings_t;

  logic                         clk;
  logic                         rst_n;
  string                        test_name;
  int unsigned                  errors;
  longint unsigned              cycle;

  logic                         ctrl_all_clear;
  logic            [NUM_BEAMS-1:0] rw_clu_generation;
  logic                         fdmt_clu_issue;
  logic            [BEAM_W-1:0] fdmt_clu_issue_beam;
  logic                         trl_clu_valid;
  det_t                         trl_clu_det;
  logic                         clu_trl_ready;
  logic                         clu_cq_cand_valid;
  rec_candidate_t               clu_cq_cand;
  logic                         clu_cq_trig_valid;
  cut_req_t                     clu_cq_trig;
  clu_blk_t                     clu_cq_cand_blk;
  clu_blk_t                     clu_cq_trig_blk;
  logic                         clu_cq_beam_clear;
  logic            [BEAM_W-1:0] clu_cq_clear_beam;
  logic                         clu_ctrl_evict;
  logic                         clu_ctrl_late_drop;
  logic                         clu_ctrl_idle;

  settings_t                    settings;
  record_t                      expected            [$];
  record_t                      seen                [$];
  int unsigned                  expected_evict;
  int unsigned                  expected_late;
  int unsigned                  seen_evict;
  int unsigned                  seen_late;
  entry_t                       ref_table           [NUM_BEAMS][CLUSTER_ENTRIES];
  bit                           ref_floor_valid     [NUM_BEAMS];
  logic            [ SEQ_W-1:0] ref_floor           [NUM_BEAMS];
  bit                           ref_key_valid       [NUM_BEAMS];
  logic            [ SEQ_W-1:0] ref_key_end         [NUM_BEAMS];
  int unsigned                  ref_key_pass        [NUM_BEAMS];
  longint unsigned              ref_epoch           [NUM_BEAMS];
  longint unsigned              ref_table_epoch     [NUM_BEAMS];
  longint unsigned              ref_issued_epoch    [NUM_BEAMS][$];
  int unsigned                  issue_beams         [$];
  longint unsigned              place_cycle         [$];
  logic [CLUSTER_ENTRIES-1:0]   place_entry         [$];
  int unsigned                  back_to_back;
  bit                           verbose;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mfrb_cluster dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_halt     (1'b0),
    .ctrl_all_clear    (ctrl_all_clear),
    .rw_clu_generation (rw_clu_generation),
    .fdmt_clu_issue    (fdmt_clu_issue),
    .fdmt_clu_issue_beam(fdmt_clu_issue_beam),
    .trl_clu_valid     (trl_clu_valid),
    .trl_clu_det       (trl_clu_det),
    .clu_trl_ready     (clu_trl_ready),
    .clu_cq_cand_valid (clu_cq_cand_valid),
    .clu_cq_cand       (clu_cq_cand),
    .cq_clu_cand_ready (1'b1),
    .clu_cq_trig_valid (clu_cq_trig_valid),
    .clu_cq_trig       (clu_cq_trig),
    .cq_clu_trig_ready (1'b1),
    .clu_cq_cand_blk   (clu_cq_cand_blk),
    .clu_cq_trig_blk   (clu_cq_trig_blk),
    .clu_cq_beam_clear (clu_cq_beam_clear),
    .clu_cq_clear_beam (clu_cq_clear_beam),
    .clu_ctrl_evict    (clu_ctrl_evict),
    .clu_ctrl_late_drop(clu_ctrl_late_drop),
    .clu_ctrl_idle     (clu_ctrl_idle)
  );

  task automatic fail(input string message);
    $display("cluster: error at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Reference of the clustering rules
  function automatic int unsigned code_of(input int unsigned pass, input int unsigned width);
    int unsigned codes[3][12];
    codes = '{
        '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11},
        '{1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13},
        '{3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}
    };
    return codes[pass][width];
  endfunction

  // One peak is better on larger S/N, then earlier time, then lower trial
  function automatic bit better(input int unsigned snr_a, input logic [SEQ_W-1:0] time_a,
                                input int unsigned dm_a, input int unsigned snr_b,
                                input logic [SEQ_W-1:0] time_b, input int unsigned dm_b);
    if (snr_a != snr_b) return snr_a > snr_b;
    if (time_a != time_b) return seq_before(time_a, time_b);
    return dm_a < dm_b;
  endfunction

  // Earliest peak of the entries in a set, the lower index on a tie
  function automatic int earliest(input int unsigned beam, input bit set[CLUSTER_ENTRIES]);
    int pick;
    pick = -1;
    for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (!set[index]) continue;
      if (pick < 0 || seq_before(ref_table[beam][index].peak_time, ref_table[beam][pick].peak_time)) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  // A trigger carries the beam's epoch count and marks a cluster whose block
  // belongs to an earlier epoch
  task automatic ref_trigger(input int unsigned beam, input int index);
    record_t record;
    record = '{kind: REC_TRIG, beam: beam, peak: ref_table[beam][index].peak_time,
               dm: ref_table[beam][index].peak_dm, width: ref_table[beam][index].peak_width,
               snr: ref_table[beam][index].peak_snr,
               epoch_count: 32'(ref_epoch[beam] % (64'd1 << EPOCH_COUNT_W)),
               old_epoch: ref_table_epoch[beam] != ref_epoch[beam], default: 0};
    ref_table[beam][index].triggered = 1'b1;
    expected.push_back(record);
  endtask

  task automatic ref_release(input int unsigned beam, input int index, input bit evicted);
    record_t record;
    entry_t  entry;
    entry = ref_table[beam][index];
    record = '{kind: REC_CAND, beam: beam, peak: entry.peak_time, dm: entry.peak_dm,
               width: entry.peak_width, snr: entry.peak_snr, members: entry.members,
               flags: (evicted ? 1 : 0) | (entry.triggered ? 2 : 0) | (entry.window ? 4 : 0),
               passes: entry.passes, dm_min: entry.dm_min, dm_max: entry.dm_max,
               first: entry.first, last: entry.last, epoch_count: 0, old_epoch: 0};
    expected.push_back(record);
    ref_floor_valid[beam] = 1'b1;
    ref_floor[beam] = entry.peak_time;
    ref_table[beam][index].valid = 1'b0;
  endtask

  // Raise the owed triggers in peak order
  task automatic ref_raise(input int unsigned beam, input bit use_mark,
                           input logic [SEQ_W-1:0] mark);
    bit owed[CLUSTER_ENTRIES];
    int pick;
    for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
      entry_t entry;
      entry = ref_table[beam][index];
      owed[index] = entry.valid && entry.peak_trig && !entry.triggered &&
          (entry.closed || (use_mark && seq_before(entry.peak_time + SEQ_W'(settings.time_link), mark)));
    end
    forever begin
      pick = earliest(beam, owed);
      if (pick < 0) break;
      ref_trigger(beam, pick);
      owed[pick] = 1'b0;
    end
  endtask

  // Release while the earliest peak is closed
  task automatic ref_release_run(input int unsigned beam);
    bit in_use[CLUSTER_ENTRIES];
    int pick;
    forever begin
      for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
        in_use[index] = ref_table[beam][index].valid;
      end
      pick = earliest(beam, in_use);
      if (pick < 0 || !ref_table[beam][pick].closed) break;
      ref_release(beam, pick, 1'b0);
    end
  endtask

  task automatic ref_block_start(input det_t item);
    int unsigned beam;
    bit greater;
    bit back;
    beam = item.beam;
    greater = !ref_key_valid[beam] || seq_before(ref_key_end[beam], item.block_end_seq) ||
        (ref_key_end[beam] == item.block_end_seq && item.pass > ref_key_pass[beam]);
    back = item.first && ref_key_valid[beam] && !greater;
    ref_key_valid[beam] = 1'b1;
    ref_key_end[beam] = item.block_end_seq;
    ref_key_pass[beam] = item.pass;

    // Flush: close all, raise, release
    if (item.first) begin
      for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
        if (ref_table[beam][index].valid) ref_table[beam][index].closed = 1'b1;
      end
      ref_raise(beam, 1'b0, '0);
      ref_release_run(beam);
      if (back) begin
        ref_floor_valid[beam] = 1'b0;
        expected.push_back('{kind: REC_CLEAR, beam: beam, default: 0});
      end
    end

    // Take the epoch in which the block was issued
    if (ref_issued_epoch[beam].size() == 0) begin
      fail($sformatf("beam %0d starts a block that was never issued", beam));
    end else begin
      ref_table_epoch[beam] = ref_issued_epoch[beam].pop_front();
    end
  endtask

  task automatic ref_detection(input det_t item);
    int unsigned beam;
    int unsigned code;
    int target;
    beam = item.beam;
    code = code_of(item.pass, item.width);
    forever begin
      int free_index;
      int victim;
      bit in_use[CLUSTER_ENTRIES];

      // Drop below the floor
      if (ref_floor_valid[beam] && seq_before(item.time_seq, ref_floor[beam])) begin
        expected_late++;
        return;
      end

      // Join the friends, lowest first, and fold the others into it
      target = -1;
      for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
        entry_t entry;
        bit friend;
        entry = ref_table[beam][index];
        friend = entry.valid && !entry.closed &&
            !seq_before(item.time_seq + SEQ_W'(settings.time_link), entry.first) &&
            !seq_before(entry.last + SEQ_W'(settings.time_link), item.time_seq) &&
            int'(item.dm) + int'(settings.dm_link) >= int'(entry.dm_min) &&
            int'(item.dm) - int'(settings.dm_link) <= int'(entry.dm_max) &&
            int'(code) + int'(settings.width_link) >= int'(entry.x_min) &&
            int'(code) - int'(settings.width_link) <= int'(entry.x_max);
        if (!friend) continue;
        if (target < 0) begin
          target = index;
          if (seq_before(item.time_seq, entry.first)) ref_table[beam][index].first = item.time_seq;
          if (seq_before(entry.last, item.time_seq)) ref_table[beam][index].last = item.time_seq;
          if (item.dm < entry.dm_min) ref_table[beam][index].dm_min = item.dm;
          if (item.dm > entry.dm_max) ref_table[beam][index].dm_max = item.dm;
          if (code < entry.x_min) ref_table[beam][index].x_min = code;
          if (code > entry.x_max) ref_table[beam][index].x_max = code;
          ref_table[beam][index].members = (entry.members + 1 > MEMBERS_LIMIT) ?
              MEMBERS_LIMIT : entry.members + 1;
          ref_table[beam][index].passes |= 1 << item.pass;
          if (better(item.snr, item.time_seq, item.dm, entry.peak_snr, entry.peak_time,
                     entry.peak_dm)) begin
            ref_table[beam][index].peak_time = item.time_seq;
            ref_table[beam][index].peak_dm = item.dm;
            ref_table[beam][index].peak_width = item.width;
            ref_table[beam][index].peak_snr = item.snr;
            ref_table[beam][index].peak_trig = item.snr >= item.trig_thresh;
          end
        end else begin
          entry_t into;
          into = ref_table[beam][target];
          if (seq_before(entry.first, into.first)) into.first = entry.first;
          if (seq_before(into.last, entry.last)) into.last = entry.last;
          if (entry.dm_min < into.dm_min) into.dm_min = entry.dm_min;
          if (entry.dm_max > into.dm_max) into.dm_max = entry.dm_max;
          if (entry.x_min < into.x_min) into.x_min = entry.x_min;
          if (entry.x_max > into.x_max) into.x_max = entry.x_max;
          into.members = (into.members + entry.members > MEMBERS_LIMIT) ? MEMBERS_LIMIT :
              into.members + entry.members;
          into.passes |= entry.passes;
          into.triggered = into.triggered || entry.triggered;
          if (better(entry.peak_snr, entry.peak_time, entry.peak_dm, into.peak_snr,
                     into.peak_time, into.peak_dm)) begin
            into.peak_time = entry.peak_time;
            into.peak_dm = entry.peak_dm;
            into.peak_width = entry.peak_width;
            into.peak_snr = entry.peak_snr;
            into.peak_trig = entry.peak_trig;
          end
          ref_table[beam][target] = into;
          ref_table[beam][index].valid = 1'b0;
        end
      end
      if (target >= 0) return;

      // Start in the lowest free entry
      free_index = -1;
      for (int index = CLUSTER_ENTRIES - 1; index >= 0; index--) begin
        if (!ref_table[beam][index].valid) free_index = index;
      end
      if (free_index >= 0) begin
        ref_table[beam][free_index] = '{valid: 1'b1, first: item.time_seq, last: item.time_seq,
                                         peak_time: item.time_seq, peak_dm: item.dm,
                                         peak_width: item.width, peak_snr: item.snr,
                                         peak_trig: item.snr >= item.trig_thresh,
                                         dm_min: item.dm, dm_max: item.dm, x_min: code,
                                         x_max: code, members: 1, passes: 1 << item.pass,
                                         default: 0};
        return;
      end

      // Evict the earliest peak, then release and test the floor again
      for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
        in_use[index] = ref_table[beam][index].valid;
      end
      victim = earliest(beam, in_use);
      if (ref_table[beam][victim].peak_trig && !ref_table[beam][victim].triggered) begin
        ref_trigger(beam, victim);
      end
      expected_evict++;
      ref_release(beam, victim, 1'b1);
      ref_release_run(beam);
    end
  endtask

  // Watermark of a block key
  function automatic logic [SEQ_W-1:0] watermark(input logic [SEQ_W-1:0] block_end,
                                                 input int unsigned block_pass);
    logic [SEQ_W-1:0] mark;
    for (int unsigned pass = 0; pass < NUM_PASSES; pass++) begin
      longint unsigned size;
      longint unsigned reach;
      logic [SEQ_W-1:0] next;
      size = 64'(BLOCK_LEN) << pass;
      reach = 64'(block_end) + ((pass <= block_pass) ? 2 : 1);
      next = SEQ_W'(((reach + size - 1) / size) * size - size);
      if (pass == 0 || seq_before(next, mark)) mark = next;
    end
    return mark;
  endfunction

  task automatic ref_block_end(input det_t item);
    int unsigned beam;
    logic [SEQ_W-1:0] mark;
    beam = item.beam;
    mark = watermark(item.block_end_seq, item.pass);
    for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
      entry_t entry;
      entry = ref_table[beam][index];
      if (!entry.valid || entry.closed) continue;
      if (seq_before(entry.last + SEQ_W'(settings.time_link), mark)) begin
        ref_table[beam][index].closed = 1'b1;
      end else if (seq_before(entry.first + SEQ_W'(settings.max_window), mark)) begin
        ref_table[beam][index].closed = 1'b1;
        ref_table[beam][index].window = 1'b1;
      end
    end
    ref_raise(beam, 1'b1, mark);
    ref_release_run(beam);
  endtask

  // Watch the records and the placements
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (clu_cq_cand_valid) begin
        seen.push_back('{kind: REC_CAND, beam: clu_cq_cand.head.beam, peak: clu_cq_cand.head.seq,
                         dm: clu_cq_cand.dm, width: clu_cq_cand.width, snr: clu_cq_cand.snr,
                         members: clu_cq_cand.members, flags: clu_cq_cand.flags,
                         passes: clu_cq_cand.passes, dm_min: clu_cq_cand.dm_min,
                         dm_max: clu_cq_cand.dm_max, first: clu_cq_cand.first_seq,
                         last: clu_cq_cand.last_seq, epoch_count: 0, old_epoch: 0});
      end
      if (clu_cq_trig_valid) begin
        seen.push_back('{kind: REC_TRIG, beam: clu_cq_trig.beam, peak: clu_cq_trig.peak_seq,
                         dm: clu_cq_trig.dm, width: clu_cq_trig.width, snr: clu_cq_trig.snr,
                         epoch_count: clu_cq_trig.epoch_count,
                         old_epoch: clu_cq_trig.old_epoch, default: 0});
      end
      if (clu_cq_beam_clear) begin
        seen.push_back('{kind: REC_CLEAR, beam: clu_cq_clear_beam, default: 0});
      end
      if (clu_ctrl_evict) seen_evict++;
      if (clu_ctrl_late_drop) seen_late++;

      // The placement is internal, so it is probed by name
      if (dut.op_place != '0) begin
        if (place_cycle.size() != 0 && place_cycle[$] + 1 == cycle) back_to_back++;
        place_cycle.push_back(cycle);
        place_entry.push_back(dut.op_place);
        if (verbose) begin
          $display("cluster: cycle %0d places dm %0d time %0d in %0h", cycle,
                   dut.s3_item_q.det.dm, dut.s3_item_q.det.time_seq, dut.op_place);
        end
      end
    end
  end

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      for (int index = 0; index < CLUSTER_ENTRIES; index++) begin
        ref_table[beam][index] = '{default: 0};
      end
      ref_floor_valid[beam] = 1'b0;
      ref_floor[beam] = '0;
      ref_key_valid[beam] = 1'b0;
      ref_key_end[beam] = '0;
      ref_key_pass[beam] = 0;
      ref_epoch[beam] = 0;
      ref_table_epoch[beam] = 0;
      ref_issued_epoch[beam].delete();
    end
  endtask

  // Issue the blocks one a cycle, as the scheduler reports them
  always @(negedge clk) begin
    fdmt_clu_issue = 1'b0;
    if (rst_n && issue_beams.size() != 0) begin
      fdmt_clu_issue = 1'b1;
      fdmt_clu_issue_beam = BEAM_W'(issue_beams.pop_front());
    end
  end

  // Items of a block carry its key and settings. Making one issues the block
  // in the beam's present epoch.
  function automatic det_t block_item(input int unsigned beam, input int unsigned pass,
                                      input logic [SEQ_W-1:0] block_end, input bit first);
    det_t item;
    item = '0;
    item.beam = BEAM_W'(beam);
    item.pass = PASS_W'(pass);
    item.block_end_seq = block_end;
    item.first = first;
    item.epoch_count = EPOCH_COUNT_W'(ref_epoch[beam]);
    ref_issued_epoch[beam].push_back(ref_epoch[beam]);
    issue_beams.push_back(beam);
    item.cfg.clus_time_link = 16'(settings.time_link);
    item.cfg.clus_dm_link = 12'(settings.dm_link);
    item.cfg.clus_width_link = 4'(settings.width_link);
    item.cfg.clus_max_window = 16'(settings.max_window);
    item.cfg.cand_rate = 16'hffff;
    item.cfg.trig_rate = 16'hffff;
    item.cfg.rate_window = 16'd1;
    item.trig_thresh = 16'(settings.trig_thresh);
    return item;
  endfunction

  function automatic det_t detection(input det_t block, input int unsigned dm,
                                     input int unsigned width, input logic [SEQ_W-1:0] time_seq,
                                     input int unsigned snr);
    det_t item;
    item = block;
    item.dm = DM_W'(dm);
    item.width = 4'(width);
    item.time_seq = time_seq;
    item.snr = 16'(snr);
    return item;
  endfunction

  // Offer a run of items, one a cycle while the unit takes them
  task automatic send_run(input det_t items[$], input int unsigned gap_percent);
    foreach (items[index]) begin
      bit taken;
      if (gap_percent != 0) begin
        trl_clu_valid = 1'b0;
        while ($urandom_range(99) < gap_percent) @(negedge clk);
      end
      trl_clu_valid = 1'b1;
      trl_clu_det = items[index];

      // Ready is a flop, so its value at the falling edge decides the next rising one
      do begin
        taken = clu_trl_ready;
        @(negedge clk);
      end while (!taken);
    end
    trl_clu_valid = 1'b0;
  endtask

  // Send a block: its first item starts it, the marker ends it
  task automatic send_block(input det_t block, input det_t items[$], input int unsigned gap_percent);
    det_t marker;
    det_t run[$];
    bit   started;
    started = 1'b0;
    foreach (items[index]) begin
      if (!started) ref_block_start(items[index]);
      started = 1'b1;
      ref_detection(items[index]);
      run.push_back(items[index]);
    end
    marker = block;
    marker.block_end = 1'b1;
    if (!started) ref_block_start(marker);
    ref_block_end(marker);
    run.push_back(marker);
    send_run(run, gap_percent);
  endtask

  task automatic drain();
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < DRAIN_CYCLES && waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
      quiet = (clu_ctrl_idle && !dut.in_valid) ? quiet + 1 : 0;
    end
    if (quiet < DRAIN_CYCLES) fail($sformatf("not idle after %0d cycles", WATCHDOG_CYCLES));
  endtask

  function automatic string show(input record_t record);
    case (record.kind)
      REC_CAND:
      return $sformatf(
          "candidate beam %0d peak %0d dm %0d w %0d snr %0d members %0d flags %0h passes %0h dm %0d..%0d t %0d..%0d",
          record.beam,
          record.peak,
          record.dm,
          record.width,
          record.snr,
          record.members,
          record.flags,
          record.passes,
          record.dm_min,
          record.dm_max,
          record.first,
          record.last
      );
      REC_TRIG:
      return $sformatf(
          "trigger beam %0d peak %0d dm %0d w %0d snr %0d epoch count %0d%s",
          record.beam,
          record.peak,
          record.dm,
          record.width,
          record.snr,
          record.epoch_count,
          record.old_epoch ? ", earlier epoch" : ""
      );
      default: return $sformatf("beam clear %0d", record.beam);
    endcase
  endfunction

  function automatic bit same(input record_t a, input record_t b);
    return a.kind == b.kind && a.beam == b.beam && a.peak == b.peak && a.dm == b.dm &&
        a.width == b.width && a.snr == b.snr && a.members == b.members && a.flags == b.flags &&
        a.passes == b.passes && a.dm_min == b.dm_min && a.dm_max == b.dm_max &&
        a.first == b.first && a.last == b.last && a.epoch_count == b.epoch_count &&
        a.old_epoch == b.old_epoch;
  endfunction

  // Compare the records in order with the reference
  task automatic compare();
    int unsigned count;
    count = (seen.size() < expected.size()) ? seen.size() : expected.size();
    for (int unsigned index = 0; index < count; index++) begin
      if (!same(seen[index], expected[index])) begin
        fail($sformatf("record %0d is %s", index, show(seen[index])));
        fail($sformatf("record %0d expected %s", index, show(expected[index])));
        break;
      end
    end
    if (seen.size() != expected.size()) begin
      fail($sformatf("%0d records, expected %0d", seen.size(), expected.size()));
    end
    if (seen_evict != expected_evict) begin
      fail($sformatf("%0d evictions, expected %0d", seen_evict, expected_evict));
    end
    if (seen_late != expected_late) begin
      fail($sformatf("%0d late drops, expected %0d", seen_late, expected_late));
    end
    $display("cluster: %0d records, %0d evictions, %0d late drops, %0d back-to-back placements",
             seen.size(), seen_evict, seen_late, back_to_back);
  endtask

  // Close every cluster of a beam with a block far ahead
  task automatic close_beam(input int unsigned beam, input logic [SEQ_W-1:0] block_end);
    det_t none[$];
    send_block(block_item(beam, 0, block_end, 1'b0), none, 0);
  endtask

  // Restart a beam: toggle the generation of its pass-0 ring
  task automatic restart_beam(input int unsigned beam, input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      @(negedge clk);
      rw_clu_generation[beam] = !rw_clu_generation[beam];
      ref_epoch[beam]++;
      repeat (2) @(negedge clk);
    end
  endtask

  // Leave a cluster open with its trigger owed: the peak lies within the time
  // link of the block's watermark
  task automatic open_owed(input int unsigned beam, input logic [SEQ_W-1:0] block_end,
                           input bit first, input int unsigned dm);
    det_t block;
    det_t items[$];
    block = block_item(beam, 0, block_end, first);
    items.push_back(detection(block, dm, 2, block_end - 3, 3000 + dm));
    send_block(block, items, 0);
    drain();
  endtask

  // Owed triggers raised by the flush at the first block after a number of
  // restarts with no block between, then by a block that was issued before
  // restarts, by restarts while a block is clustered, and by a pass enabled
  // again with no restart
  task automatic test_epoch();
    int unsigned restarts[] = '{16, 17, 32, 64, 65, 1};
    int unsigned back[] = '{63, 64};
    logic [SEQ_W-1:0] block_end[NUM_BEAMS];
    det_t block;
    det_t items[$];
    int unsigned triggers;
    int unsigned old_triggers;

    triggers = 0;
    block_end = '{default: TIME_BASE + SEQ_W'(31)};
    foreach (restarts[round]) begin
      int unsigned beam;
      beam = round % NUM_BEAMS;
      $display("cluster: beam %0d, %0d restarts with no block between", beam, restarts[round]);
      open_owed(beam, block_end[beam], 1'b1, 100 + round);
      restart_beam(beam, restarts[round]);
      block_end[beam] += SEQ_W'(64);
      open_owed(beam, block_end[beam], 1'b1, 200 + round);
    end

    // Blocks issued 63 and 64 restarts back, whose own triggers are raised at
    // their ends
    foreach (back[round]) begin
      $display("cluster: beam 0, a block issued %0d restarts back", back[round]);
      block_end[0] += SEQ_W'(512);
      block = block_item(0, 0, block_end[0], 1'b1);
      restart_beam(0, back[round]);
      items.delete();
      items.push_back(detection(block, 300 + round, 2, block_end[0] - 150, 3300 + round));
      send_block(block, items, 0);
      drain();
    end

    // Restarts between the detections and the end of their block
    $display("cluster: beam 1, restarts while a block is clustered");
    block_end[1] += SEQ_W'(512);
    block = block_item(1, 0, block_end[1], 1'b1);
    items.delete();
    items.push_back(detection(block, 310, 2, block_end[1] - 150, 3310));
    ref_block_start(items[0]);
    ref_detection(items[0]);
    send_run(items, 0);
    repeat (DRAIN_CYCLES) @(negedge clk);
    restart_beam(1, 16);
    block.block_end = 1'b1;
    ref_block_end(block);
    items.delete();
    items.push_back(block);
    send_run(items, 0);
    drain();

    // A pass enabled again starts with a flush in the same epoch
    $display("cluster: beam 2, a pass enabled again with no restart");
    block_end[2] += SEQ_W'(64);
    open_owed(2, block_end[2], 1'b1, 320);
    block_end[2] += SEQ_W'(64);
    open_owed(2, block_end[2], 1'b1, 330);

    // Close with a flush, because a beam that restarted starts with one
    items.delete();
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      send_block(block_item(beam, 0, block_end[beam] + SEQ_W'(4096), 1'b1), items, 0);
    end
    drain();

    // Check that both marks were expected
    old_triggers = 0;
    foreach (expected[index]) begin
      if (expected[index].kind == REC_TRIG) begin
        triggers++;
        if (expected[index].old_epoch) old_triggers++;
      end
    end
    $display("cluster: %0d triggers, %0d of them of an earlier epoch", triggers, old_triggers);
    if (old_triggers != 10 || triggers != 17) begin
      fail("the reference does not mark the expected triggers");
    end
  endtask

  // Two detections of one beam, decided in consecutive cycles, join one
  // cluster, and a run of three clusters interleaved item by item follows
  task automatic test_back_to_back();
    det_t block;
    det_t items[$];
    logic [SEQ_W-1:0] block_end;
    int unsigned first_place;

    block_end = TIME_BASE + SEQ_W'(31);
    block = block_item(0, 0, block_end, 1'b1);
    items.push_back(detection(block, 100, 2, block_end - 20, 3000));
    items.push_back(detection(block, 101, 2, block_end - 19, 3100));
    first_place = place_cycle.size();
    send_block(block, items, 0);
    drain();
    if (place_cycle.size() != first_place + 2 ||
        place_cycle[first_place+1] != place_cycle[first_place] + 1) begin
      fail("the two detections were not placed in consecutive cycles");
    end else if (place_entry[first_place] != place_entry[first_place+1]) begin
      fail($sformatf("the second detection went to entry %0h, not %0h",
                     place_entry[first_place+1], place_entry[first_place]));
    end

    // Interleave three clusters so each placement forwards into another entry
    block_end += SEQ_W'(32);
    block = block_item(0, 0, block_end, 1'b0);
    items.delete();
    for (int unsigned step = 0; step < 12; step++) begin
      int unsigned lane;
      lane = step % 3;
      items.push_back(detection(block, 300 + 100 * lane + step / 3, lane,
                                block_end - 30 + SEQ_W'(step), 2000 + 37 * ((step * 7) % 12)));
    end
    send_block(block, items, 0);
    close_beam(0, block_end + SEQ_W'(4096));
    drain();
    if (back_to_back < 12) fail($sformatf("only %0d back-to-back placements", back_to_back));
  endtask

  // A merge frees an entry, the next detection starts in it while its
  // relations were formed before the free, and the one after joins it
  task automatic test_freed_entry();
    det_t block;
    det_t items[$];
    logic [SEQ_W-1:0] block_end;
    int unsigned first_place;

    block_end = TIME_BASE + SEQ_W'(31);
    block = block_item(1, 0, block_end, 1'b1);
    items.push_back(detection(block, 200, 1, block_end - 28, 2500));
    items.push_back(detection(block, 208, 1, block_end - 27, 2600));
    items.push_back(detection(block, 400, 1, block_end - 26, 2700));
    items.push_back(detection(block, 204, 1, block_end - 25, 2800));
    items.push_back(detection(block, 600, 1, block_end - 24, 2900));
    items.push_back(detection(block, 601, 1, block_end - 23, 2950));
    items.push_back(detection(block, 401, 1, block_end - 22, 2650));
    first_place = place_cycle.size();
    send_block(block, items, 0);
    close_beam(1, block_end + SEQ_W'(4096));
    drain();

    // Placements: 200 in 0, 208 in 1, 400 in 2, 204 joins 0 and folds 1,
    // 600 starts in the freed 1, 601 joins it next cycle, 401 joins 2
    if (place_cycle.size() < first_place + 7) begin
      fail("fewer placements than detections");
    end else begin
      if (place_entry[first_place+4] != CLUSTER_ENTRIES'(2)) begin
        fail($sformatf("the detection after the merge went to %0h, not to the freed entry",
                       place_entry[first_place+4]));
      end
      if (place_entry[first_place+5] != CLUSTER_ENTRIES'(2) ||
          place_cycle[first_place+5] != place_cycle[first_place+4] + 1) begin
        fail("the detection after it did not join the freed entry in the next cycle");
      end
    end
  endtask

  // With one entry free, a detection takes it while the next one, with two
  // friends, is about to merge; a detection then starts in the entry the
  // merge frees, and the next finds the table full and evicts
  task automatic test_last_free();
    det_t block;
    det_t items[$];
    logic [SEQ_W-1:0] block_end;
    int unsigned first_place;

    block_end = TIME_BASE + SEQ_W'(63);
    block = block_item(2, 0, block_end, 1'b1);
    for (int unsigned index = 0; index < CLUSTER_ENTRIES - 1; index++) begin
      items.push_back(detection(block, (index == 3) ? 186 : 100 + 40 * index, 0,
                                block_end - 15 + SEQ_W'(index), 1000 + 10 * index));
    end
    send_block(block, items, 0);
    drain();

    block_end += SEQ_W'(32);
    block = block_item(2, 0, block_end, 1'b0);
    items.delete();
    items.push_back(detection(block, 1500, 0, block_end - 20, 3000));
    items.push_back(detection(block, 183, 0, block_end - 19, 3100));
    items.push_back(detection(block, 1800, 0, block_end - 18, 1200));
    items.push_back(detection(block, 2000, 0, block_end - 17, 1300));
    first_place = place_cycle.size();
    send_block(block, items, 0);
    drain();
    if (place_cycle.size() >= first_place + 4) begin
      if (place_entry[first_place] != CLUSTER_ENTRIES'(1 << (CLUSTER_ENTRIES - 1))) begin
        fail($sformatf("the first detection went to %0h, not to the last free entry",
                       place_entry[first_place]));
      end
      if (place_cycle[first_place+1] != place_cycle[first_place] + 1) begin
        fail("the merging detection was not decided in the next cycle");
      end
      if (place_entry[first_place+2] != CLUSTER_ENTRIES'(1 << 3)) begin
        fail($sformatf("the detection after the merge went to %0h, not to the freed entry 3",
                       place_entry[first_place+2]));
      end
    end else begin
      fail("fewer placements than detections");
    end
    close_beam(2, block_end + SEQ_W'(4096));
    drain();
  endtask

  // Random detections of every beam, with merges, evictions, triggers,
  // window closes, late drops and restarts, against the reference
  task automatic test_random(input int unsigned blocks, input logic [SEQ_W-1:0] base);
    logic [SEQ_W-1:0] beam_end[NUM_BEAMS];
    bit started[NUM_BEAMS];
    beam_end = '{default: base + SEQ_W'(31)};
    started = '{default: 1'b0};
    $display("cluster: first block end %0h", base + SEQ_W'(31));
    for (int unsigned count = 0; count < blocks; count++) begin
      int unsigned beam;
      int unsigned pass;
      int unsigned dets;
      bit first;
      det_t block;
      det_t items[$];
      logic [SEQ_W-1:0] block_end;

      beam = $urandom_range(NUM_BEAMS - 1);
      first = !started[beam] || ($urandom_range(60) == 0);
      started[beam] = 1'b1;
      pass = $urandom_range(2);
      beam_end[beam] += SEQ_W'(32 * $urandom_range(1, 3));
      block_end = beam_end[beam];
      if (first && $urandom_range(1)) block_end -= SEQ_W'(256);
      block = block_item(beam, pass, block_end, first);
      dets = $urandom_range(24);
      for (int unsigned index = 0; index < dets; index++) begin
        items.push_back(detection(block, 64 * $urandom_range(7) + $urandom_range(40),
                                  $urandom_range(11), block_end - SEQ_W'($urandom_range(160)),
                                  $urandom_range(900, 4000)));
      end
      send_block(block, items, (count % 4 == 0) ? 30 : 0);
      if (count % 100 == 99) begin
        $display("cluster: %0d of %0d blocks sent, %0d records", count + 1, blocks, seen.size());
      end
    end
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      $display("cluster: beam %0d last block end %0h", beam, beam_end[beam]);
    end
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_clear = 1'b0;
    rw_clu_generation = '0;
    fdmt_clu_issue = 1'b0;
    fdmt_clu_issue_beam = '0;
    trl_clu_valid = 1'b0;
    trl_clu_det = '0;
    expected_evict = 0;
    expected_late = 0;
    seen_evict = 0;
    seen_late = 0;
    back_to_back = 0;
    settings = '{time_link: 8, dm_link: 4, width_link: 2, max_window: 512, trig_thresh: 2900};
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    verbose = $test$plusargs("verbose");
    $display("cluster: test %s", test_name);
    reset_pulse();

    case (test_name)
      "back_to_back": test_back_to_back();
      "freed_entry": test_freed_entry();
      "last_free": begin
        settings.time_link = 32;
        test_last_free();
      end
      "random": begin
        settings = '{time_link: 24, dm_link: 6, width_link: 2, max_window: 128, trig_thresh: 3500};
        test_random(400, TIME_BASE);
      end
      "epoch": test_epoch();
      "random_wrap": begin
        settings = '{time_link: 24, dm_link: 6, width_link: 2, max_window: 128, trig_thresh: 3500};
        test_random(400, WRAP_BASE);
      end
      default: begin
        $display("FAIL cluster_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    compare();
    if (errors != 0) begin
      $display("FAIL cluster_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS cluster_%s", test_name);
    $finish;
  end

endmodule
