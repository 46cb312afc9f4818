// Primitive testbench top

module mfrb_prim_tb;

  import mfrb_prim_tb_pkg::*;

  localparam int unsigned RESET_STAGES = 2;
  localparam int unsigned NUM_FIFOS = 8;
  localparam int unsigned NUM_RAMS = 14;
  localparam int unsigned MIN_POPS = 500;
  localparam int unsigned MIN_READS = 500;

  logic              clk;
  logic              rst_n;
  logic              rst_sync_n;
  logic        [1:0] mode;
  int                fifo_errors   [NUM_FIFOS];
  int                fifo_pops     [NUM_FIFOS];
  int                fifo_fulls    [NUM_FIFOS];
  int                ram_errors    [ NUM_RAMS];
  int                ram_reads     [ NUM_RAMS];
  int                sync_errors;
  int unsigned       cycle_count;
  int unsigned       max_cycles;
  int unsigned       segments;
  int unsigned       reset_count;
  int unsigned       release_edges;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset synchronizer under test
  mfrb_rst_sync #(
    .STAGES(RESET_STAGES)
  ) u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // Flop FIFOs
  mfrb_prim_fifo_env #(
    .USE_RAM(1'b0),
    .WIDTH  (16),
    .DEPTH  (1),
    .NAME   ("fifo 1x16")
  ) u_fifo_1 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[0]),
    .pop_count  (fifo_pops[0]),
    .full_count (fifo_fulls[0])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b0),
    .WIDTH  (8),
    .DEPTH  (2),
    .NAME   ("fifo 2x8")
  ) u_fifo_2 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[1]),
    .pop_count  (fifo_pops[1]),
    .full_count (fifo_fulls[1])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b0),
    .WIDTH  (33),
    .DEPTH  (5),
    .NAME   ("fifo 5x33")
  ) u_fifo_5 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[2]),
    .pop_count  (fifo_pops[2]),
    .full_count (fifo_fulls[2])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b0),
    .WIDTH  (20),
    .DEPTH  (16),
    .NAME   ("fifo 16x20")
  ) u_fifo_16 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[3]),
    .pop_count  (fifo_pops[3]),
    .full_count (fifo_fulls[3])
  );

  // RAM FIFOs
  mfrb_prim_fifo_env #(
    .USE_RAM(1'b1),
    .WIDTH  (24),
    .DEPTH  (2),
    .NAME   ("ram fifo 2x24")
  ) u_ram_fifo_2 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[4]),
    .pop_count  (fifo_pops[4]),
    .full_count (fifo_fulls[4])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b1),
    .WIDTH  (24),
    .DEPTH  (8),
    .NAME   ("ram fifo 8x24")
  ) u_ram_fifo_8 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[5]),
    .pop_count  (fifo_pops[5]),
    .full_count (fifo_fulls[5])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b1),
    .WIDTH  (50),
    .DEPTH  (100),
    .NAME   ("ram fifo 100x50")
  ) u_ram_fifo_100 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[6]),
    .pop_count  (fifo_pops[6]),
    .full_count (fifo_fulls[6])
  );

  mfrb_prim_fifo_env #(
    .USE_RAM(1'b1),
    .WIDTH  (130),
    .DEPTH  (512),
    .NAME   ("ram fifo 512x130")
  ) u_ram_fifo_512 (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .mode       (mode),
    .error_count(fifo_errors[7]),
    .pop_count  (fifo_pops[7]),
    .full_count (fifo_fulls[7])
  );

  // RAM wrappers, flop and macro sizes
  mfrb_prim_ram_env #(
    .TWO_PORT(1'b0),
    .WIDTH   (16),
    .DEPTH   (200),
    .NAME    ("ram sp 200x16")
  ) u_sp_small (
    .clk        (clk),
    .error_count(ram_errors[0]),
    .read_count (ram_reads[0])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT(1'b0),
    .WIDTH   (70),
    .DEPTH   (600),
    .NAME    ("ram sp 600x70")
  ) u_sp_tiled (
    .clk        (clk),
    .error_count(ram_errors[1]),
    .read_count (ram_reads[1])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT(1'b0),
    .WIDTH   (39),
    .DEPTH   (4096),
    .NAME    ("ram sp 4096x39")
  ) u_sp_deep (
    .clk        (clk),
    .error_count(ram_errors[2]),
    .read_count (ram_reads[2])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT(1'b1),
    .WIDTH   (8),
    .DEPTH   (64),
    .NAME    ("ram 1r1w 64x8")
  ) u_dual_small (
    .clk        (clk),
    .error_count(ram_errors[3]),
    .read_count (ram_reads[3])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT(1'b1),
    .WIDTH   (100),
    .DEPTH   (300),
    .NAME    ("ram 1r1w 300x100")
  ) u_dual_tiled (
    .clk        (clk),
    .error_count(ram_errors[4]),
    .read_count (ram_reads[4])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT(1'b1),
    .WIDTH   (46),
    .DEPTH   (160),
    .NAME    ("ram 1r1w 160x46")
  ) u_dual_narrow (
    .clk        (clk),
    .error_count(ram_errors[5]),
    .read_count (ram_reads[5])
  );

  // Pipelined RAM wrappers, several macro groups in the macro view
  mfrb_prim_ram_env #(
    .TWO_PORT (1'b0),
    .PIPELINED(1'b1),
    .WIDTH    (16),
    .DEPTH    (200),
    .NAME     ("ram sp pipelined 200x16")
  ) u_sp_pipe_small (
    .clk        (clk),
    .error_count(ram_errors[6]),
    .read_count (ram_reads[6])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT (1'b0),
    .PIPELINED(1'b1),
    .WIDTH    (64),
    .DEPTH    (2600),
    .NAME     ("ram sp pipelined 2600x64")
  ) u_sp_pipe_groups (
    .clk        (clk),
    .error_count(ram_errors[7]),
    .read_count (ram_reads[7])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT (1'b1),
    .PIPELINED(1'b1),
    .WIDTH    (64),
    .DEPTH    (1200),
    .NAME     ("ram 1r1w pipelined 1200x64")
  ) u_dual_pipe_groups (
    .clk        (clk),
    .error_count(ram_errors[8]),
    .read_count (ram_reads[8])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT (1'b1),
    .PIPELINED(1'b1),
    .WIDTH    (150),
    .DEPTH    (500),
    .NAME     ("ram 1r1w pipelined 500x150")
  ) u_dual_pipe_wide (
    .clk        (clk),
    .error_count(ram_errors[9]),
    .read_count (ram_reads[9])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT (1'b0),
    .PIPELINED(1'b1),
    .WIDTH    (39),
    .DEPTH    (4096),
    .NAME     ("ram sp pipelined 4096x39")
  ) u_sp_pipe_deep (
    .clk        (clk),
    .error_count(ram_errors[10]),
    .read_count (ram_reads[10])
  );

  mfrb_prim_ram_env #(
    .TWO_PORT (1'b1),
    .PIPELINED(1'b1),
    .WIDTH    (100),
    .DEPTH    (300),
    .NAME     ("ram 1r1w pipelined 300x100")
  ) u_dual_pipe_tiled (
    .clk        (clk),
    .error_count(ram_errors[11]),
    .read_count (ram_reads[11])
  );

  // Four macro rows a group, as in the RFI statistics RAM
  mfrb_prim_ram_env #(
    .TWO_PORT (1'b1),
    .PIPELINED(1'b1),
    .WIDTH    (128),
    .DEPTH    (1024),
    .NAME     ("ram 1r1w pipelined 1024x128")
  ) u_dual_pipe_rows (
    .clk        (clk),
    .error_count(ram_errors[12]),
    .read_count (ram_reads[12])
  );

  // Four macro rows and three columns read directly, as in the RFI spectrum buffer
  mfrb_prim_ram_env #(
    .TWO_PORT(1'b1),
    .WIDTH   (140),
    .DEPTH   (512),
    .NAME    ("ram 1r1w 512x140")
  ) u_dual_columns (
    .clk        (clk),
    .error_count(ram_errors[13]),
    .read_count (ram_reads[13])
  );

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > max_cycles) begin
      $display("error: watchdog expired after %0d cycles", max_cycles);
      $fatal(1);
    end
  end

  // Check the synchronizer
  // Assertion must reach the output at once, release only after the stages.
  always @(negedge rst_n) begin
    #1;
    if (rst_sync_n !== 1'b0) begin
      $display("error: synchronized reset still high after assertion");
      sync_errors++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_edges = 0;
    end else if (!rst_sync_n) begin
      release_edges++;
    end
  end

  always @(posedge rst_sync_n) begin
    if (release_edges != RESET_STAGES) begin
      $display("error: reset released after %0d edges, expected %0d", release_edges, RESET_STAGES);
      sync_errors++;
    end
  end

  // Release the reset off the clock edge
  task automatic release_reset();
    @(posedge clk);
    #($urandom_range(1, 8));
    rst_n = 1'b1;
  endtask

  // Assert the reset between edges, in mid-traffic
  task automatic pulse_reset();
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    reset_count++;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    release_reset();
  endtask

  // Run segments of traffic in random modes
  initial begin
    automatic int unsigned total_errors = 0;
    automatic int unsigned segment_cycles;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 400_000;
    end
    if (!$value$plusargs("segments=%d", segments)) begin
      segments = 60;
    end
    cycle_count = 0;
    reset_count = 0;
    sync_errors = 0;
    release_edges = 0;
    mode = MODE_RANDOM;

    // Start high so that the first assertion is an edge
    $display("prim: reset");
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    release_reset();

    for (int unsigned segment = 0; segment < segments; segment++) begin
      mode = 2'($urandom_range(0, 3));
      segment_cycles = $urandom_range(100, 1200);
      if (segment % 10 == 0) begin
        $display("prim: segment %0d of %0d, mode %0d, cycle %0d", segment, segments, mode,
                 cycle_count);
      end
      repeat (segment_cycles) @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        pulse_reset();
      end
    end
    repeat (4) @(posedge clk);

    // Report
    for (int unsigned index = 0; index < NUM_FIFOS; index++) begin
      total_errors += fifo_errors[index];
      if (fifo_pops[index] < MIN_POPS) begin
        $display("error: FIFO %0d popped only %0d words", index, fifo_pops[index]);
        total_errors++;
      end
      if (fifo_fulls[index] == 0) begin
        $display("error: FIFO %0d was never full", index);
        total_errors++;
      end
    end
    for (int unsigned index = 0; index < NUM_RAMS; index++) begin
      total_errors += ram_errors[index];
      if (ram_reads[index] < MIN_READS) begin
        $display("error: RAM %0d checked only %0d reads", index, ram_reads[index]);
        total_errors++;
      end
    end
    total_errors += sync_errors;
    $display("prim: %0d cycles, %0d resets in traffic, %0d errors", cycle_count, reset_count,
             total_errors);
    if (total_errors != 0) begin
      $display("prim: FAIL");
      $fatal(1);
    end
    $display("prim: PASS");
    $finish;
  end

endmodule
