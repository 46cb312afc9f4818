// Cluster unit corner cases

module mfrb_cluster_corner_tb;

  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;

  localparam logic [SEQ_W-1:0] TIME_BASE = SEQ_W'(64'h10_0000);
  localparam int unsigned BLOCK_STEP = 32;
  localparam int unsigned FLUSH_STEP = 2048;
  localparam int unsigned DET_OFFSET = 16;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam logic [15:0] TIME_LINK = 16'd8;
  localparam logic [11:0] DM_LINK = 12'd2;

  typedef struct {
    int unsigned beam;
    logic [SEQ_W-1:0] seq;
    logic [DM_W-1:0] dm;
    logic [15:0] snr;
  } cluster_t;

  typedef struct {
    int unsigned read_beam;
    bit write;
    int unsigned write_beam;
  } swap_t;

  logic                         clk;
  logic                         rst_n;
  string                        test_name;
  int unsigned                  errors;
  longint unsigned              cycle;

  logic                         ctrl_all_clear;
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

  cluster_t                     sent                [        $];
  cluster_t                     released            [        $];
  swap_t                        swaps               [        $];
  int unsigned                  ram_reads;
  int unsigned                  ram_writes;
  int unsigned                  triggers;
  int unsigned                  evictions;
  int unsigned                  late_drops;
  logic            [ SEQ_W-1:0] beam_end            [NUM_BEAMS];
  bit                           beam_seen           [NUM_BEAMS];
  bit                           resident_valid;
  int unsigned                  resident;
  int unsigned                  next_dm;
  int unsigned                  issue_beams         [        $];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mfrb_cluster dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_halt      (1'b0),
    .ctrl_all_clear     (ctrl_all_clear),
    .rw_clu_generation  ('0),
    .fdmt_clu_issue     (fdmt_clu_issue),
    .fdmt_clu_issue_beam(fdmt_clu_issue_beam),
    .trl_clu_valid      (trl_clu_valid),
    .trl_clu_det        (trl_clu_det),
    .clu_trl_ready      (clu_trl_ready),
    .clu_cq_cand_valid  (clu_cq_cand_valid),
    .clu_cq_cand        (clu_cq_cand),
    .cq_clu_cand_ready  (1'b1),
    .clu_cq_trig_valid  (clu_cq_trig_valid),
    .clu_cq_trig        (clu_cq_trig),
    .cq_clu_trig_ready  (1'b1),
    .clu_cq_cand_blk    (clu_cq_cand_blk),
    .clu_cq_trig_blk    (clu_cq_trig_blk),
    .clu_cq_beam_clear  (clu_cq_beam_clear),
    .clu_cq_clear_beam  (clu_cq_clear_beam),
    .clu_ctrl_evict     (clu_ctrl_evict),
    .clu_ctrl_late_drop (clu_ctrl_late_drop),
    .clu_ctrl_idle      (clu_ctrl_idle)
  );

  task automatic fail(input string message);
    $display("cluster_corner: error at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Watch the table RAM and the records
  // The RAM port is internal, so it is probed by name. A table moves only
  // when a block of another beam starts, and then in one cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (dut.ram_we && !dut.ram_re) begin
        fail($sformatf("table RAM written without a swap, beam %0d", dut.ram_waddr));
      end
      if (dut.ram_re) begin
        ram_reads++;
        if (swaps.size() == 0) begin
          fail($sformatf("table RAM read of beam %0d without a beam change", dut.ram_raddr));
        end else begin
          swap_t expected;
          expected = swaps.pop_front();
          if (int'(dut.ram_raddr) != expected.read_beam) begin
            fail($sformatf("swap read beam %0d, expected %0d", dut.ram_raddr, expected.read_beam));
          end
          if (dut.ram_we != expected.write) begin
            fail($sformatf(
                 "swap to beam %0d %s the working table",
                 expected.read_beam,
                 dut.ram_we ? "wrote" : "did not write"
                 ));
          end else if (expected.write && int'(dut.ram_waddr) != expected.write_beam) begin
            fail($sformatf("swap wrote beam %0d, expected %0d", dut.ram_waddr, expected.write_beam
                 ));
          end
        end
      end
      if (dut.ram_we) ram_writes++;
      if (clu_cq_cand_valid) begin
        cluster_t record;
        record.beam = int'(clu_cq_cand.head.beam);
        record.seq  = clu_cq_cand.head.seq;
        record.dm   = clu_cq_cand.dm;
        record.snr  = clu_cq_cand.snr;
        if (clu_cq_cand.members != 16'd1) begin
          fail($sformatf(
               "candidate of beam %0d at %0d has %0d members, expected 1",
               record.beam,
               record.seq,
               clu_cq_cand.members
               ));
        end
        released.push_back(record);
      end
      if (clu_cq_trig_valid) triggers++;
      if (clu_ctrl_evict) evictions++;
      if (clu_ctrl_late_drop) late_drops++;
    end
  end

  task automatic reset_pulse(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Issue the blocks one a cycle, as the scheduler reports them
  always @(negedge clk) begin
    fdmt_clu_issue = 1'b0;
    if (rst_n && issue_beams.size() != 0) begin
      fdmt_clu_issue = 1'b1;
      fdmt_clu_issue_beam = BEAM_W'(issue_beams.pop_front());
    end
  end

  // Offer one item and wait until the input buffer takes it
  task automatic send(input det_t item);
    trl_clu_valid = 1'b1;
    trl_clu_det   = item;
    do begin
      @(posedge clk);
    end while (!clu_trl_ready);
    @(negedge clk);
    trl_clu_valid = 1'b0;
  endtask

  function automatic det_t block_item(input int unsigned beam, input logic [SEQ_W-1:0] block_end,
                                      input bit first);
    det_t item;
    item = '0;
    item.beam = BEAM_W'(beam);
    item.pass = '0;
    item.block_end_seq = block_end;
    item.first = first;
    item.cfg.clus_time_link = TIME_LINK;
    item.cfg.clus_dm_link = DM_LINK;
    item.cfg.clus_width_link = '0;
    item.cfg.clus_max_window = 16'hffff;
    item.cfg.cand_rate = 16'hffff;
    item.cfg.trig_rate = 16'hffff;
    item.cfg.rate_window = 16'd1;
    item.trig_thresh = 16'hffff;
    return item;
  endfunction

  // Send one block of a beam: its detections, then its end marker
  task automatic send_block(input int unsigned beam, input int unsigned detections,
                            input int unsigned step);
    det_t item;
    bit   first;

    // Note the swap that the block's first item causes
    if (!resident_valid || resident != beam) begin
      swaps.push_back('{read_beam: beam, write: resident_valid, write_beam: resident});
    end
    resident_valid = 1'b1;
    resident = beam;

    issue_beams.push_back(beam);
    first = !beam_seen[beam];
    beam_seen[beam] = 1'b1;
    beam_end[beam] += SEQ_W'(step);

    // Space the detections in DM, so that each one is a cluster of its own
    for (int unsigned index = 0; index < detections; index++) begin
      cluster_t cluster;
      item = block_item(beam, beam_end[beam], first);
      item.dm = DM_W'(next_dm);
      item.width = 4'(index % 4);
      item.time_seq = beam_end[beam] - SEQ_W'(DET_OFFSET + index);
      item.snr = 16'(1000 + next_dm);
      next_dm = (next_dm + 3 * int'(DM_LINK) + 1) % (1 << DM_W);
      cluster.beam = beam;
      cluster.seq = item.time_seq;
      cluster.dm = item.dm;
      cluster.snr = item.snr;
      sent.push_back(cluster);
      send(item);
    end

    item = block_item(beam, beam_end[beam], first);
    item.block_end = 1'b1;
    send(item);
  endtask

  // Wait until the unit is idle with nothing buffered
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

  // Every detection comes back once, as its own cluster, in time order per beam
  task automatic compare_clusters();
    bit                      matched   [];
    logic        [SEQ_W-1:0] last_seq  [NUM_BEAMS];
    bit                      last_valid[NUM_BEAMS];
    int unsigned             missing;

    matched = new[sent.size()];
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) last_valid[beam] = 1'b0;
    foreach (released[index]) begin
      int found;
      cluster_t record;
      record = released[index];
      found  = -1;
      foreach (sent[other]) begin
        if (!matched[other] && sent[other].beam == record.beam && sent[other].seq == record.seq &&
            sent[other].dm == record.dm && sent[other].snr == record.snr) begin
          found = other;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected candidate: beam %0d seq %0d dm %0d snr %0d",
             record.beam,
             record.seq,
             record.dm,
             record.snr
             ));
      end else begin
        matched[found] = 1'b1;
      end
      if (last_valid[record.beam] && seq_before(record.seq, last_seq[record.beam])) begin
        fail($sformatf(
             "beam %0d released %0d after %0d", record.beam, record.seq, last_seq[record.beam]));
      end
      last_valid[record.beam] = 1'b1;
      last_seq[record.beam]   = record.seq;
    end
    missing = 0;
    foreach (sent[index]) begin
      if (!matched[index]) begin
        missing++;
        if (missing <= 8) begin
          fail($sformatf(
               "missing candidate: beam %0d seq %0d dm %0d",
               sent[index].beam,
               sent[index].seq,
               sent[index].dm
               ));
        end
      end
    end
  endtask

  // Blocks of several beams in a shuffled order, then a flush of every beam
  task automatic test_table_swap();
    int unsigned order[];
    int unsigned changes;
    int unsigned previous;

    order = '{0, 0, 1, 1, 1, 2, 0, 3, 1, 1, 0, 2, 2, 3, 0, 0, 3, 2, 1, 0, 1, 3, 3, 2};
    reset_pulse(4);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      beam_end[beam]  = TIME_BASE + SEQ_W'(BLOCK_STEP * beam - 1);
      beam_seen[beam] = 1'b0;
    end
    resident_valid = 1'b0;
    resident = 0;
    next_dm = 20;

    changes = 0;
    previous = NUM_BEAMS;
    foreach (order[index]) begin
      int unsigned beam;
      beam = order[index] % NUM_BEAMS;
      if (beam != previous) changes++;
      previous = beam;
      send_block(beam, 1 + index % 3, BLOCK_STEP);
      if (index % 6 == 5) begin
        $display("cluster_corner: %0d of %0d blocks sent, %0d clusters released", index + 1,
                 order.size(), released.size());
      end
    end

    // Close every cluster with a block far ahead
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      if (beam != previous) changes++;
      previous = beam;
      send_block(beam, 0, FLUSH_STEP);
    end
    drain();

    $display("cluster_corner: %0d blocks, %0d beam changes, RAM reads %0d, writes %0d",
             order.size() + NUM_BEAMS, changes, ram_reads, ram_writes);
    $display("cluster_corner: %0d detections sent, %0d candidates released", sent.size(),
             released.size());
    if (ram_reads != changes) fail($sformatf("%0d table reads, expected %0d", ram_reads, changes));
    if (ram_writes != changes - 1) begin
      fail($sformatf("%0d table writes, expected %0d", ram_writes, changes - 1));
    end
    if (swaps.size() != 0) fail($sformatf("%0d swaps never happened", swaps.size()));
    if (triggers != 0 || evictions != 0 || late_drops != 0) begin
      fail($sformatf(
           "%0d triggers, %0d evictions, %0d late drops, expected none",
           triggers,
           evictions,
           late_drops
           ));
    end
    compare_clusters();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_clear = 1'b0;
    fdmt_clu_issue = 1'b0;
    fdmt_clu_issue_beam = '0;
    trl_clu_valid = 1'b0;
    trl_clu_det = '0;
    ram_reads = 0;
    ram_writes = 0;
    triggers = 0;
    evictions = 0;
    late_drops = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("cluster_corner: test %s", test_name);

    case (test_name)
      "table_swap": test_table_swap();
      default: begin
        $display("FAIL cluster_corner_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    if (errors != 0) begin
      $display("FAIL cluster_corner_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS cluster_corner_%s", test_name);
    $finish;
  end

endmodule
