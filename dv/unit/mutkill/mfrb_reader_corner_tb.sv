// FDMT input reader corner cases

module mfrb_reader_corner_tb;

  import mfrb_pkg::*;

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;
  localparam int unsigned BLOCK_SAMPLES = OVERLAP + BLOCK_LEN;
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam int unsigned READ_LATENCY = 20;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned IDLE_LIMIT = 2000;
  localparam int unsigned WINDOW_STEPS = 8;
  localparam int unsigned RESTART_GAP = 3;
  localparam logic [PAGE_W-1:0] HIST_PAGE = PAGE_W'('h00000);
  localparam logic [PAGE_W-1:0] P1_PAGE = PAGE_W'('h20000);
  localparam logic [PAGE_W-1:0] P2_PAGE = PAGE_W'('h22000);

  // Block handed to the reader, and what its output must carry
  typedef struct {
    int unsigned     beam;
    int unsigned     pass;
    longint unsigned start;
    int unsigned     requests;
  } block_t;

  // Read waiting in the memory stand-in
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } read_t;

  logic                                            clk;
  logic                                            rst_n;
  string                                           test_name;
  int unsigned                                     errors;

  // Reader ports
  mem_cfg_t                                        mem_cfg;
  ring_state_t     [NUM_BEAMS-1:0][NUM_PASSES-1:0] ring_state;
  logic                                            sch_valid;
  fdmt_blk_t                                       sch_blk;
  logic                                            rd_ready;
  logic                                            read_done;
  logic            [   BEAM_W-1:0]                 read_beam;
  logic            [   PASS_W-1:0]                 read_pass;
  logic                                            req_valid;
  mm_rd_req_t                                      req;
  logic                                            mem_valid;
  mm_rd_data_t                                     mem_data;
  logic                                            out_valid;
  fdmt_in_beat_t                                   out_beat;
  logic                                            out_ready;
  logic                                            reader_idle;

  // Scoreboard
  block_t                                          blocks       [        $];
  read_t                                           reads        [        $];
  longint unsigned                                 restart_edge [NUM_BEAMS] [NUM_PASSES];
  int unsigned                                     current;
  int unsigned                                     accepted;
  int unsigned                                     streamed;
  int unsigned                                     out_sample;
  int unsigned                                     out_nonzero;
  int unsigned                                     done_reports;
  int unsigned                                     beam_requests[NUM_BEAMS] [NUM_PASSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mfrb_fdmt_reader dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_halt    (1'b0),
    .ctrl_all_clear   (1'b0),
    .ctrl_all_mem_cfg (mem_cfg),
    .rw_all_ring_state(ring_state),
    .sch_rd_valid     (sch_valid),
    .sch_rd_blk       (sch_blk),
    .rd_sch_ready     (rd_ready),
    .rd_sch_read_done (read_done),
    .rd_sch_read_beam (read_beam),
    .rd_sch_read_pass (read_pass),
    .rd_mm_rd_valid   (req_valid),
    .rd_mm_rd_req     (req),
    .mm_rd_rd_ready   (1'b1),
    .mm_rd_rd_valid   (mem_valid),
    .mm_rd_rd_data    (mem_data),
    .rd_on_valid      (out_valid),
    .rd_on_beat       (out_beat),
    .on_rd_ready      (out_ready),
    .rd_ctrl_idle     (reader_idle)
  );

  task automatic fail(input string message);
    $display("reader_corner: error at cycle %0d: %s", $time / 10, message);
    errors++;
  endtask

  // Posedge that follows the present time, with inputs driven at each negedge
  function automatic longint unsigned next_edge();
    return longint'($time / 10);
  endfunction

  function automatic longint unsigned ring_depth(input int unsigned pass);
    return (pass == 0) ? longint'(HIST_DEPTH) : longint'(DEC_DEPTH);
  endfunction

  function automatic longint unsigned ring_base(input int unsigned pass);
    logic [PAGE_W-1:0] page;
    page = (pass == 0) ? HIST_PAGE : (pass == 1) ? P1_PAGE : P2_PAGE;
    return longint'(page) << PAGE_SHIFT;
  endfunction

  function automatic longint unsigned sample_addr(input block_t block, input int unsigned sample);
    longint unsigned depth;
    longint unsigned slot;
    depth = ring_depth(block.pass);
    slot  = longint'(block.beam) * depth + (block.start - OVERLAP + sample) % depth;
    return ring_base(block.pass) + slot * SPEC_BEATS;
  endfunction

  // Every memory beat carries its own address
  function automatic logic [AXI_DATA_W-1:0] beat_data(input longint unsigned addr);
    return {(AXI_DATA_W / 64) {64'h8000_0000_0000_0000 | 64'(addr)}};
  endfunction

  // Find the beam and pass whose ring holds a beat
  task automatic ring_of(input longint unsigned addr, output int beam, output int pass);
    beam = -1;
    pass = -1;
    for (int unsigned candidate = 0; candidate < NUM_PASSES; candidate++) begin
      longint unsigned low;
      longint unsigned size;
      low  = ring_base(candidate);
      size = ring_depth(candidate) * SPEC_BEATS;
      if (addr >= low && addr < low + NUM_BEAMS * size) begin
        beam = int'((addr - low) / size);
        pass = int'(candidate);
      end
    end
  endtask

  // Watch the request, memory and output ports before each posedge
  always begin
    @(negedge clk);
    #2;
    if (rst_n) begin

      // Take a request and check it against the restarts of its ring
      // The memory side is always ready, so every request is valid for one
      // cycle and was formed in the cycle before.
      if (req_valid) begin
        int beam;
        int pass;
        ring_of(longint'(req.addr), beam, pass);
        if (beam < 0) begin
          fail($sformatf("request at 0x%0h outside the input rings", req.addr));
        end else begin
          beam_requests[beam][pass]++;
          if (next_edge() - 1 >= restart_edge[beam][pass]) begin
            fail($sformatf(
                 "beam %0d pass %0d read at 0x%0h, formed at cycle %0d after its restart at cycle %0d",
                 beam,
                 pass,
                 req.addr,
                 next_edge() - 1,
                 restart_edge[beam][pass]
                 ));
          end
          if (blocks.size() <= current) begin
            fail("request before any block");
          end else if (blocks[current].beam != beam || blocks[current].pass != pass) begin
            fail($sformatf(
                 "request of beam %0d pass %0d while block %0d of beam %0d pass %0d is requested",
                 beam,
                 pass,
                 current,
                 blocks[current].beam,
                 blocks[current].pass
                 ));
          end else begin
            blocks[current].requests++;
          end
        end
        reads.push_back('{addr: longint'(req.addr), beats: int'(req.len) + 1,
                        due: next_edge() + READ_LATENCY});
      end

      // Follow the output stream block by block
      if (out_valid && out_ready) begin
        if (streamed >= blocks.size()) begin
          fail("output beat without a block");
        end else begin
          block_t block;
          logic [AXI_DATA_W-1:0] expected;
          block = blocks[streamed];
          expected = '0;
          if (out_beat.blk.beam != BEAM_W'(block.beam) || out_beat.blk.pass != PASS_W'(block.pass) ||
              out_beat.blk.start != SEQ_W'(block.start)) begin
            fail($sformatf(
                 "output of block %0d carries beam %0d pass %0d start %0d",
                 streamed,
                 out_beat.blk.beam,
                 out_beat.blk.pass,
                 out_beat.blk.start
                 ));
          end
          if (int'(out_beat.sample) != out_sample / SPEC_BEATS) begin
            fail($sformatf(
                 "block %0d beat %0d has sample %0d", streamed, out_sample, out_beat.sample));
          end
          if (block.requests != 0) begin
            expected =
                beat_data(sample_addr(block, out_sample / SPEC_BEATS) + out_sample % SPEC_BEATS);
          end
          if (out_beat.data != expected) begin
            fail($sformatf(
                 "block %0d beat %0d data %0s",
                 streamed,
                 out_sample,
                 (expected == '0) ? "not zero" : "differs from the ring"
                 ));
          end
          if (out_beat.data != '0) out_nonzero++;
          if (out_beat.last != (out_sample == BLOCK_SAMPLES * SPEC_BEATS - 1)) begin
            fail($sformatf("block %0d last flag on beat %0d", streamed, out_sample));
          end
          out_sample++;
          if (out_beat.last) begin
            out_sample = 0;
            streamed++;
          end
        end
      end

      // Match each read-done report to the blocks in stream order
      if (read_done) begin
        if (done_reports >= blocks.size() || int'(read_beam) != blocks[done_reports].beam ||
            int'(read_pass) != blocks[done_reports].pass) begin
          fail($sformatf(
               "read-done report %0d names beam %0d pass %0d", done_reports, read_beam, read_pass));
        end
        done_reports++;
      end

      // Return the oldest read beat by beat once its latency has passed
      mem_valid = 1'b0;
      mem_data  = '0;
      if (reads.size() > 0 && reads[0].due <= next_edge()) begin
        mem_valid = 1'b1;
        mem_data.data = beat_data(reads[0].addr);
        mem_data.last = (reads[0].beats == 1);
        reads[0].addr++;
        reads[0].beats--;
        if (reads[0].beats == 0) void'(reads.pop_front());
      end
    end
  end

  // Open a ring of one beam and pass with durable samples from the epoch on
  task automatic open_ring(input int unsigned beam, input int unsigned pass,
                           input longint unsigned epoch, input longint unsigned durable);
    ring_state[beam][pass].started = 1'b1;
    ring_state[beam][pass].epoch = SEQ_W'(epoch);
    ring_state[beam][pass].durable = SEQ_W'(durable);
    ring_state[beam][pass].valid_from = SEQ_W'(epoch);
  endtask

  // Restart a ring at an epoch with nothing durable yet, as the ring writer does
  task automatic restart_ring(input int unsigned beam, input int unsigned pass,
                              input longint unsigned epoch);
    ring_state[beam][pass].generation = !ring_state[beam][pass].generation;
    ring_state[beam][pass].epoch = SEQ_W'(epoch);
    ring_state[beam][pass].durable = SEQ_W'(epoch);
    ring_state[beam][pass].valid_from = SEQ_W'(epoch);
    if (restart_edge[beam][pass] > next_edge()) restart_edge[beam][pass] = next_edge();
    $display("reader_corner: cycle %0d: beam %0d pass %0d restarts at epoch %0d", next_edge(),
             beam, pass, epoch);
  endtask

  // Hand a block to the reader and return the posedge that accepts it
  task automatic issue(input int unsigned beam, input int unsigned pass,
                       input longint unsigned start, output longint unsigned edge_taken);
    @(negedge clk);
    sch_valid = 1'b1;
    sch_blk = '0;
    sch_blk.beam = BEAM_W'(beam);
    sch_blk.pass = PASS_W'(pass);
    sch_blk.start = SEQ_W'(start);
    sch_blk.first = 1'b1;
    for (int unsigned wait_cycles = 0;; wait_cycles++) begin
      #1;
      if (rd_ready) break;
      if (wait_cycles == IDLE_LIMIT) begin
        fail($sformatf("block of beam %0d pass %0d never accepted", beam, pass));
        break;
      end
      @(negedge clk);
    end
    edge_taken = next_edge();

    // Book the block after the posedge, as the last request of the block
    // before can still be seen at this negedge
    @(negedge clk);
    sch_valid = 1'b0;
    restart_edge[beam][pass] = '1;
    current = blocks.size();
    blocks.push_back('{beam: beam, pass: pass, start: start, requests: 0});
    accepted++;
  endtask

  // Wait until every accepted block has left and the reader reports idle
  task automatic drain(input string label);
    for (int unsigned cycles = 0; cycles < IDLE_LIMIT; cycles++) begin
      @(negedge clk);
      if (streamed == accepted && reader_idle && reads.size() == 0) return;
    end
    fail($sformatf(
         "%s: %0d of %0d blocks streamed, idle %0b", label, streamed, accepted, reader_idle));
  endtask

  // Two restarts of a beam while its block waits for room in the output queue
  task automatic restart_in_setup();
    longint unsigned edge_taken;
    int unsigned     waiting;

    out_ready = 1'b0;
    open_ring(0, 0, 4096, 4096 + 1024);
    open_ring(1, 0, 4096, 4096 + 1024);
    open_ring(2, 0, 4096, 4096 + 1024);
    open_ring(3, 0, 4096, 4096 + 1024);
    open_ring(2, 1, 2048, 2048 + 512);

    // Fill the queue of blocks behind the held output
    issue(0, 0, 4096 + 64, edge_taken);
    issue(2, 0, 4096 + 96, edge_taken);
    issue(3, 0, 4096 + 128, edge_taken);
    issue(2, 1, 2048 + 64, edge_taken);
    issue(1, 0, 4096 + 160, edge_taken);
    waiting = blocks.size() - 1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (rd_ready) fail("the reader took the next block while its queue was full");
    $display("reader_corner: cycle %0d: block of beam 1 waits with the output held", next_edge());

    // Restart away and back to the same epoch, three cycles apart
    restart_ring(1, 0, 4096 + 5000);
    repeat (RESTART_GAP) @(negedge clk);
    restart_ring(1, 0, 4096);
    repeat (SETTLE_CYCLES) @(negedge clk);

    out_ready = 1'b1;
    drain("setup wait");
    if (blocks[waiting].requests != 0) begin
      fail($sformatf(
           "beam 1 block read in %0d requests after its epoch ended", blocks[waiting].requests));
    end
    $display("reader_corner: setup wait: %0d blocks streamed, beam 1 pass 0 read %0d times",
             streamed, beam_requests[1][0]);
  endtask

  // Two restarts three cycles apart, stepped through the cycles between the
  // epoch and the first request of a block
  task automatic restart_in_window();
    for (int unsigned step = 0; step < WINDOW_STEPS; step++) begin
      longint unsigned edge_taken;
      int unsigned     index;

      out_ready = 1'b1;
      open_ring(3, 1, 1024, 1024 + 900);
      repeat (2) @(negedge clk);
      issue(3, 1, 1024 + 64 + 32 * step, edge_taken);
      index = blocks.size() - 1;

      // Reach the negedge before posedge edge_taken + 1 + step
      repeat (step) @(negedge clk);
      restart_ring(3, 1, 1024 + 3000);
      repeat (RESTART_GAP) @(negedge clk);
      restart_ring(3, 1, 1024);
      drain($sformatf("window step %0d", step));
      $display("reader_corner: window step %0d: accepted at cycle %0d, %0d requests", step,
               edge_taken, blocks[index].requests);
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b1;
    sch_valid = 1'b0;
    sch_blk = '0;
    out_ready = 1'b0;
    mem_valid = 1'b0;
    mem_data = '0;
    ring_state = '0;
    mem_cfg = '0;
    mem_cfg.hist_base = HIST_PAGE;
    mem_cfg.p1_base = P1_PAGE;
    mem_cfg.p2_base = P2_PAGE;
    current = 0;
    accepted = 0;
    streamed = 0;
    out_sample = 0;
    out_nonzero = 0;
    done_reports = 0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        restart_edge[beam][pass]  = '1;
        beam_requests[beam][pass] = 0;
      end
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("reader_corner: test %s", test_name);

    // Give reset a falling edge before the first clock, as the flops reset on it
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test_name)
      "restart_twice": begin
        restart_in_setup();
        restart_in_window();
      end
      default: begin
        $display("FAIL reader_corner_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    // Every streamed block must be reported to the scheduler once
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (done_reports != streamed) begin
      fail($sformatf("%0d read-done reports for %0d blocks", done_reports, streamed));
    end
    $display("reader_corner: %0d blocks accepted, %0d streamed, %0d nonzero beats", accepted,
             streamed, out_nonzero);
    if (errors != 0) begin
      $display("FAIL reader_corner_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS reader_corner_%s", test_name);
    $finish;
  end

endmodule
