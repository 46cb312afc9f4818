// Ingest FIFO stimulus and scoreboard

module mfrb_ingest_fifo_env #(
  parameter int unsigned WIDTH     = 130,
  parameter int unsigned DEPTH     = 512,
  parameter bit          PIPELINED = 1'b0,
  parameter string       NAME      = "fifo"
) (
  input  logic       clk,
  input  logic       rst_n,
  input  logic [1:0] mode,
  input  logic       clear,
  output int         error_count,
  output int         pop_count,
  output int         burst_count,
  output int         rollback_count
);

  import mfrb_ingest_tb_pkg::*;

  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PACKET_MAX = 20;
  localparam int unsigned BURST_LEVEL = (DEPTH < 64) ? DEPTH : 64;

  logic                          wr_valid;
  logic        [      WIDTH-1:0] wr_data;
  logic                          wr_commit;
  logic                          wr_rollback;
  logic                          rd_valid;
  logic                          rd_ready;
  logic        [      WIDTH-1:0] rd_data;
  logic        [LEVEL_WIDTH-1:0] level;

  logic        [      WIDTH-1:0] committed_queue[$];
  logic        [      WIDTH-1:0] open_queue     [$];
  int unsigned                   packet_left;
  bit                            packet_closing;
  bit                            draining;
  bit                            drain_started;
  bit                            released;

  // Device under test
  mfrb_ingest_fifo #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .PIPELINED(PIPELINED)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .wr_valid   (wr_valid),
    .wr_data    (wr_data),
    .wr_commit  (wr_commit),
    .wr_rollback(wr_rollback),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_data    (rd_data),
    .level      (level)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  initial begin
    error_count = 0;
    pop_count = 0;
    burst_count = 0;
    rollback_count = 0;
    wr_valid = 1'b0;
    wr_data = '0;
    wr_commit = 1'b0;
    wr_rollback = 1'b0;
    rd_ready = 1'b0;
    packet_left = 0;
    packet_closing = 1'b0;
    draining = 1'b0;
    drain_started = 1'b0;
    released = 1'b0;
  end

  // Check outputs, update the model, drive the next cycle
  always @(posedge clk) begin
    automatic bit pop = rd_valid && rd_ready;
    automatic int unsigned total = committed_queue.size() + open_queue.size();
    automatic int unsigned room;
    automatic bit write;

    if (!rst_n || clear) begin
      // Logic held in reset from power-up has no reset edge in simulation,
      // so the output is scored in reset only after the first release.
      if (!rst_n && released && rd_valid) begin
        $display("[%s] error: output valid in reset", NAME);
        error_count++;
      end
      committed_queue.delete();
      open_queue.delete();
      packet_left = 0;
      packet_closing = 1'b0;
      draining = 1'b0;
      drain_started = 1'b0;
      wr_valid <= 1'b0;
      wr_commit <= 1'b0;
      wr_rollback <= 1'b0;
      rd_ready <= 1'b0;
    end else begin
      released = 1'b1;

      // Compare the level with the model
      if (int'(level) != total) begin
        $display("[%s] error: level %0d, model holds %0d", NAME, level, total);
        error_count++;
      end

      // Check the popped word
      if (pop) begin
        if (committed_queue.size() == 0) begin
          $display("[%s] error: pop with nothing committed", NAME);
          error_count++;
        end else begin
          if (rd_data != committed_queue[0]) begin
            $display("[%s] error: popped %h, expected %h", NAME, rd_data, committed_queue[0]);
            error_count++;
          end
          void'(committed_queue.pop_front());
        end
        pop_count++;
      end

      // Demand one pop a cycle through a drain, which starts with a full stage
      if (draining) begin
        if (drain_started && !pop && committed_queue.size() != 0) begin
          $display("[%s] error: drain stalled with %0d committed", NAME, committed_queue.size());
          error_count++;
        end
        drain_started = drain_started || pop;
        if (committed_queue.size() == 0) begin
          draining = 1'b0;
          drain_started = 1'b0;
          burst_count++;
        end
      end else if (mode == MODE_BURST && committed_queue.size() >= BURST_LEVEL &&
                   open_queue.size() == 0) begin
        draining = 1'b1;
      end

      // Apply the write side of this edge
      if (wr_valid) begin
        open_queue.push_back(wr_data);
      end
      if (wr_commit) begin
        while (open_queue.size() != 0) begin
          committed_queue.push_back(open_queue.pop_front());
        end
      end else if (wr_rollback) begin
        open_queue.delete();
      end

      // Write a packet, then commit it or roll it back
      total = committed_queue.size() + open_queue.size();
      room  = DEPTH - total;
      write = 1'b0;
      if (packet_left == 0 && !packet_closing && !draining && chance(
              mode == MODE_BURST ? 100 : 40
          )) begin
        packet_left = 1 + ($urandom() % PACKET_MAX);
      end
      if (packet_left != 0 && room == 0) begin
        packet_left = 0;
        packet_closing = open_queue.size() != 0;
      end
      if (packet_left != 0 && !draining && chance(mode == MODE_RANDOM ? 60 : 100)) begin
        write = 1'b1;
        packet_left--;
      end
      wr_valid <= write;
      wr_data <= random_word();
      wr_commit <= 1'b0;
      wr_rollback <= 1'b0;

      // Commit with the last beat, or later by itself
      // A rollback never comes with a write, as in the header check.
      if (write && packet_left == 0) begin
        if (mode == MODE_RANDOM && chance(50)) begin
          packet_closing = 1'b1;
        end else begin
          wr_commit <= 1'b1;
        end
      end else if (packet_closing && chance(mode == MODE_RANDOM ? 30 : 100)) begin
        packet_closing = 1'b0;
        if (mode == MODE_RANDOM && chance(30)) begin
          wr_rollback <= 1'b1;
          rollback_count++;
        end else begin
          wr_commit <= 1'b1;
        end
      end
      rd_ready <= draining || (mode == MODE_STREAM) || chance(mode == MODE_BURST ? 0 : 50);
    end
  end

endmodule
