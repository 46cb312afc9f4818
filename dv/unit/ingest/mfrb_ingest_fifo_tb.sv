// Ingest FIFO testbench top

module mfrb_ingest_fifo_tb;

  import mfrb_ingest_tb_pkg::*;

  localparam int unsigned NUM_FIFOS = 3;
  localparam int unsigned SEGMENT_CYCLES = 4000;
  localparam int unsigned MIN_POPS = 2000;
  localparam int unsigned MIN_BURSTS = 4;
  localparam int unsigned MIN_ROLLBACKS = 20;

  logic              clk;
  logic              rst_n;
  logic              clear;
  logic        [1:0] mode;
  int                errors      [NUM_FIFOS];
  int                pops        [NUM_FIFOS];
  int                bursts      [NUM_FIFOS];
  int                rollbacks   [NUM_FIFOS];
  int unsigned       max_cycles;
  int unsigned       cycle_count;
  int unsigned       clear_count;

  // Bind the FIFO checker, as the top-level checkers bind it
  bind mfrb_ingest_fifo mfrb_ingest_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .STAGE_DEPTH(STAGE_DEPTH)
  ) u_ingest_fifo_chk (.*);

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Resync queue size, read directly
  mfrb_ingest_fifo_env #(
    .WIDTH    (128),
    .DEPTH    (16),
    .PIPELINED(1'b0),
    .NAME     ("direct 16x128")
  ) u_direct_16 (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (mode),
    .clear         (clear),
    .error_count   (errors[0]),
    .pop_count     (pops[0]),
    .burst_count   (bursts[0]),
    .rollback_count(rollbacks[0])
  );

  // Input FIFO of the small configuration
  mfrb_ingest_fifo_env #(
    .WIDTH    (130),
    .DEPTH    (512),
    .PIPELINED(1'b1),
    .NAME     ("pipelined 512x130")
  ) u_pipelined_512 (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (mode),
    .clear         (clear),
    .error_count   (errors[1]),
    .pop_count     (pops[1]),
    .burst_count   (bursts[1]),
    .rollback_count(rollbacks[1])
  );

  // Input FIFO of the full configuration, two parts
  mfrb_ingest_fifo_env #(
    .WIDTH    (130),
    .DEPTH    (4096),
    .PIPELINED(1'b1),
    .NAME     ("pipelined 4096x130")
  ) u_pipelined_4096 (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode          (mode),
    .clear         (clear),
    .error_count   (errors[2]),
    .pop_count     (pops[2]),
    .burst_count   (bursts[2]),
    .rollback_count(rollbacks[2])
  );

  // Run segments of each mode, with a reset and search clears between them
  initial begin
    automatic int total_errors = 0;
    automatic bit short = 1'b0;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200_000;
    end
    rst_n = 1'b0;
    clear = 1'b0;
    mode = MODE_RANDOM;
    cycle_count = 0;
    clear_count = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    while (cycle_count < max_cycles) begin
      mode = ($urandom() % 3 == 0) ? MODE_STREAM : ($urandom() % 2 == 0) ? MODE_BURST : MODE_RANDOM;
      $display("ingest_fifo: cycle %0d, mode %0d", cycle_count, mode);
      for (int unsigned cycle = 0; cycle < SEGMENT_CYCLES; cycle++) begin
        @(posedge clk);
        #1;
        clear = (mode == MODE_RANDOM) && ($urandom() % 1000 == 0);
        clear_count += int'(clear);
        cycle_count++;
      end
      if (cycle_count >= max_cycles / 2 && cycle_count < max_cycles / 2 + SEGMENT_CYCLES) begin
        $display("ingest_fifo: reset at cycle %0d", cycle_count);
        #2 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    clear = 1'b0;
    @(posedge clk);

    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      $display("ingest_fifo: fifo %0d, %0d pops, %0d drains, %0d rollbacks, %0d errors", fifo,
               pops[fifo], bursts[fifo], rollbacks[fifo], errors[fifo]);
      total_errors += errors[fifo];
      if (pops[fifo] < MIN_POPS || bursts[fifo] < MIN_BURSTS || rollbacks[fifo] < MIN_ROLLBACKS) begin
        short = 1'b1;
      end
    end
    $display("ingest_fifo: %0d search clears", clear_count);
    if (total_errors == 0 && !short && clear_count != 0) begin
      $display("ingest_fifo: PASS");
    end else begin
      $display("ingest_fifo: FAIL, %0d errors%s", total_errors,
               short ? ", too little traffic" : "");
    end
    $finish;
  end

endmodule
