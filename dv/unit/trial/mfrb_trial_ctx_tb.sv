// Trial context testbench

module mfrb_trial_ctx_tb;

  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 200;
  localparam int unsigned LOOKUP_CYCLES = GAP_DEPTH + TIMEOUT_CYCLES;
  localparam int unsigned DIST_MAX = (1 << GAP_DIST_W) - 1;
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  logic                              clk;
  logic                              rst_n;
  string                             test_name;
  int unsigned                       errors;
  int unsigned                       checks;
  longint unsigned                   cycle;

  logic                              ctrl_all_clear;
  cfg_commit_t                       ctrl_all_commit;
  bank_info_t      [  NUM_BANKS-1:0] ctrl_all_bank_info;
  logic                              in_ctx_alloc;
  fdmt_blk_t                         in_ctx_blk;
  logic                              out_ctx_free;
  logic                              rw_trl_gap_valid;
  logic            [     BEAM_W-1:0] rw_trl_gap_beam;
  logic            [      SEQ_W-1:0] rw_trl_gap_seq;
  logic            [      SEQ_W-1:0] rw_trl_gap_next;
  logic                              ctx_in_room;
  logic            [      CTX_W-1:0] ctx_in_tag;
  logic            [        CTX_W:0] ctx_fetch_ptr;
  trl_ctx_t        [    NUM_CTX-1:0] ctx_all;
  logic                              ctx_ctrl_busy;
  logic                              ctx_chk_gap_drop;
  logic                              ctx_chk_gap_restart;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  mfrb_trial_ctx dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (ctrl_all_clear),
    .ctrl_all_commit    (ctrl_all_commit),
    .ctrl_all_bank_info (ctrl_all_bank_info),
    .in_ctx_alloc       (in_ctx_alloc),
    .in_ctx_blk         (in_ctx_blk),
    .out_ctx_free       (out_ctx_free),
    .rw_trl_gap_valid   (rw_trl_gap_valid),
    .rw_trl_gap_beam    (rw_trl_gap_beam),
    .rw_trl_gap_seq     (rw_trl_gap_seq),
    .rw_trl_gap_next    (rw_trl_gap_next),
    .ctx_in_room        (ctx_in_room),
    .ctx_in_tag         (ctx_in_tag),
    .ctx_fetch_ptr      (ctx_fetch_ptr),
    .ctx_all            (ctx_all),
    .ctx_ctrl_busy      (ctx_ctrl_busy),
    .ctx_chk_gap_drop   (ctx_chk_gap_drop),
    .ctx_chk_gap_restart(ctx_chk_gap_restart)
  );

  task automatic fail(input string message);
    $display("trial_ctx: error at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Reference age: blocks since the epoch modulo the block range of the pass,
  // saturated
  function automatic int unsigned ref_age(input longint unsigned block, input longint unsigned epoch,
                                          input int unsigned pass);
    longint unsigned range;
    longint unsigned since;
    range = 64'd1 << (SEQ_W - BLOCK_LEN_W - pass);
    since = (block - epoch) & (range - 1);
    return (since > AGE_MAX) ? AGE_MAX : int'(since);
  endfunction

  // Position of a block of the pass, wrapped into its range
  function automatic logic [SEQ_W-1:0] block_start(input longint unsigned block, input int unsigned pass);
    longint unsigned range;
    range = 64'd1 << (SEQ_W - BLOCK_LEN_W - pass);
    return SEQ_W'((block & (range - 1)) << BLOCK_LEN_W);
  endfunction

  task automatic reset_pulse();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Open a context for a block, wait until it is handed on and free it
  task automatic run_block(input int unsigned beam, input int unsigned pass,
                           input logic [SEQ_W-1:0] start, input bit first, output trl_ctx_t ctx);
    logic [CTX_W:0] ptr;
    logic [CTX_W-1:0] tag;
    int unsigned waited;
    waited = 0;
    while (!ctx_in_room && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (!ctx_in_room) fail("no context room");
    ptr = ctx_fetch_ptr;
    tag = ctx_in_tag;
    in_ctx_alloc = 1'b1;
    in_ctx_blk = '{beam: BEAM_W'(beam), pass: PASS_W'(pass), start: start, first: first, bank: '0,
                   epoch_count: '0};
    @(negedge clk);
    in_ctx_alloc = 1'b0;
    waited = 0;
    while (ctx_fetch_ptr == ptr && waited < LOOKUP_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (ctx_fetch_ptr == ptr) fail("context never became ready");
    ctx = ctx_all[tag];
    out_ctx_free = 1'b1;
    @(negedge clk);
    out_ctx_free = 1'b0;
  endtask

  // Report a gap of the full-rate samples from first up to next
  task automatic report_gap(input int unsigned beam, input logic [SEQ_W-1:0] first,
                            input logic [SEQ_W-1:0] next);
    rw_trl_gap_valid = 1'b1;
    rw_trl_gap_beam = BEAM_W'(beam);
    rw_trl_gap_seq = first;
    rw_trl_gap_next = next;
    @(negedge clk);
    rw_trl_gap_valid = 1'b0;
  endtask

  // Start an epoch at a block and count the blocks after it
  task automatic check_ages(input int unsigned beam, input int unsigned pass, input longint unsigned epoch,
                            input int unsigned steps);
    trl_ctx_t ctx;
    run_block(beam, pass, block_start(epoch, pass), 1'b1, ctx);
    checks++;
    if (ctx.age != '0) fail($sformatf("pass %0d epoch block %0h: first block age %0d", pass, epoch, ctx.age));
    for (int unsigned step = 1; step <= steps; step++) begin
      longint unsigned block;
      int unsigned want;
      block = epoch + step;
      want = ref_age(block, epoch, pass);
      run_block(beam, pass, block_start(block, pass), 1'b0, ctx);
      checks++;
      if (ctx.age != AGE_W'(want)) begin
        fail($sformatf("beam %0d pass %0d epoch block %0h, start %0h: age %0d, expected %0d", beam, pass,
                       epoch, block_start(block, pass), ctx.age, want));
      end
    end
  endtask

  // Epochs a few blocks before the end of each pass range, so the ages run
  // across the wrap
  task automatic test_wrap();
    for (int unsigned pass = 0; pass < NUM_PASSES; pass++) begin
      longint unsigned range;
      range = 64'd1 << (SEQ_W - BLOCK_LEN_W - pass);
      for (int unsigned back = 1; back <= AGE_MAX + 1; back++) begin
        check_ages(pass % NUM_BEAMS, pass, range - back, AGE_MAX + 2);
      end
      $display("trial_ctx: pass %0d, %0d checks so far, %0d errors", pass, checks, errors);
    end
  endtask

  // Random epochs and steps, some of them near a wrap
  task automatic test_random(input int unsigned epochs);
    for (int unsigned count = 0; count < epochs; count++) begin
      int unsigned pass;
      longint unsigned range;
      longint unsigned epoch;
      pass = $urandom_range(NUM_PASSES - 1);
      range = 64'd1 << (SEQ_W - BLOCK_LEN_W - pass);
      if ($urandom_range(1)) begin
        epoch = range - longint'($urandom_range(1, 2 * AGE_MAX));
      end else begin
        epoch = {$urandom, $urandom} & (range - 1);
      end
      check_ages($urandom_range(NUM_BEAMS - 1), pass, epoch, $urandom_range(1, 2 * AGE_MAX));
      if (count % 50 == 49) begin
        $display("trial_ctx: %0d of %0d epochs, %0d checks, %0d errors", count + 1, epochs, checks, errors);
      end
    end
  endtask

  // A gap that ends at the last sequence number before the wrap lies one
  // block before the end of block 0
  task automatic test_gap_wrap();
    trl_ctx_t ctx;
    longint unsigned range;
    range = 64'd1 << (SEQ_W - BLOCK_LEN_W);
    run_block(0, 0, block_start(range - 2, 0), 1'b1, ctx);
    run_block(0, 0, block_start(range - 1, 0), 1'b0, ctx);
    report_gap(0, SEQ_W'(-64'sd16), '0);
    run_block(0, 0, '0, 1'b0, ctx);
    checks++;
    if (ctx.gap_dist != GAP_DIST_W'(BLOCK_LEN)) begin
      fail($sformatf("gap distance %0d across the wrap, expected %0d", ctx.gap_dist, BLOCK_LEN));
    end
    $display("trial_ctx: gap distance across the wrap %0d", ctx.gap_dist);
  endtask

  // Reference gap tracking of one beam: every gap reported, how many of them
  // blocks have taken, and the recorded last missing sample
  longint unsigned gap_first[$];
  longint unsigned gap_last[$];
  int unsigned     gap_taken;
  bit              ref_known;
  longint unsigned ref_last;
  longint unsigned gap_next_free;

  task automatic ref_clear();
    gap_first.delete();
    gap_last.delete();
    gap_taken = 0;
    ref_known = 1'b0;
    ref_last = 0;
  endtask

  // Report a gap at or after the first free sample, far enough from the
  // previous gap that the unit keeps it as an entry of its own
  task automatic push_gap(input int unsigned beam, input int unsigned spread, input int unsigned length);
    longint unsigned first;
    first = gap_next_free + longint'($urandom_range(spread));
    report_gap(beam, SEQ_W'(first), SEQ_W'(first + length));
    gap_first.push_back(first);
    gap_last.push_back(first + length - 1);
    gap_next_free = first + length + GAP_SPAN_MIN;
  endtask

  // Look up a block and compare its distance with the reference, which takes
  // every gap that starts at or before the block end
  task automatic check_block(input int unsigned beam, input longint unsigned block, input int unsigned extra);
    trl_ctx_t ctx;
    longint unsigned block_end;
    int unsigned want;
    block_end = block * BLOCK_LEN + BLOCK_LEN - 1;
    while ((gap_taken < gap_first.size()) && (gap_first[gap_taken] <= block_end)) begin
      ref_known = 1'b1;
      ref_last = gap_last[gap_taken];
      gap_taken++;
    end
    if (!ref_known) begin
      want = DIST_MAX;
    end else if (ref_last > block_end) begin
      want = 0;
    end else begin
      want = ((block_end - ref_last) > DIST_MAX) ? DIST_MAX : int'(block_end - ref_last);
    end

    // Report later gaps while the lookup runs
    if (gap_next_free <= block_end) gap_next_free = block_end + 1;
    fork
      run_block(beam, 0, SEQ_W'(block * BLOCK_LEN), 1'b0, ctx);
      for (int unsigned count = 0; count < extra; count++) begin
        push_gap(beam, 4, 1);
      end
    join
    checks++;
    if (ctx.gap_dist != GAP_DIST_W'(want)) begin
      fail($sformatf("beam %0d block end %0d: gap distance %0d, expected %0d", beam, block_end, ctx.gap_dist,
                     want));
    end
  endtask

  // Blocks that skip ahead over several pending gaps, with more gaps arriving
  // during each lookup, then a full queue that keeps dropping its oldest
  // entry while a long walk reads it
  task automatic test_walk(input int unsigned rounds);
    trl_ctx_t ctx;
    longint unsigned block;
    ref_clear();
    gap_next_free = 40;
    block = 0;
    run_block(1, 0, '0, 1'b1, ctx);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned ahead;
      ahead = (gap_next_free > block * BLOCK_LEN + 3000) ? 0 : $urandom_range(12);
      for (int unsigned count = 0; count < ahead; count++) begin
        push_gap(1, 200, $urandom_range(1, 20));
      end
      block += longint'($urandom_range(1, 16));
      check_block(1, block, $urandom_range(3));
      if (round % 50 == 49) begin
        $display("trial_ctx: %0d of %0d lookups, %0d gaps, %0d errors", round + 1, rounds, gap_first.size(),
                 errors);
      end
    end

    ref_clear();
    gap_next_free = 100;
    run_block(2, 0, '0, 1'b1, ctx);
    for (int unsigned count = 0; count < GAP_DEPTH + 88; count++) begin
      push_gap(2, 0, 1);
    end
    check_block(2, (gap_first[300] + 10) / BLOCK_LEN, 60);
    check_block(2, (gap_first[301] + 10) / BLOCK_LEN, 8);
    check_block(2, (gap_last[gap_last.size() - 1] + 1) / BLOCK_LEN, 0);
    $display("trial_ctx: full queue, %0d gaps, %0d checks, %0d errors", gap_first.size(), checks, errors);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_clear = 1'b0;
    ctrl_all_commit = '0;
    ctrl_all_bank_info = '0;
    ctrl_all_bank_info[0].valid = 1'b1;
    in_ctx_alloc = 1'b0;
    in_ctx_blk = '0;
    out_ctx_free = 1'b0;
    rw_trl_gap_valid = 1'b0;
    rw_trl_gap_beam = '0;
    rw_trl_gap_seq = '0;
    rw_trl_gap_next = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("trial_ctx: test %s", test_name);
    reset_pulse();

    case (test_name)
      "wrap": begin
        test_wrap();
        test_gap_wrap();
      end
      "random": test_random(300);
      "walk": test_walk(400);
      default: begin
        $display("FAIL trial_ctx_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    if (errors != 0) begin
      $display("FAIL trial_ctx_%s: %0d errors in %0d checks", test_name, errors, checks);
      $fatal(1);
    end
    $display("PASS trial_ctx_%s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
