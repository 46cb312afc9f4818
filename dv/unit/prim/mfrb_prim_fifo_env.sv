// FIFO stimulus and scoreboard

module mfrb_prim_fifo_env #(
  parameter bit          USE_RAM = 1'b0,
  parameter int unsigned WIDTH   = 8,
  parameter int unsigned DEPTH   = 4,
  parameter string       NAME    = "fifo"
) (
  input  logic       clk,
  input  logic       rst_n,
  input  logic [1:0] mode,
  output int         error_count,
  output int         pop_count,
  output int         full_count
);

  import mfrb_prim_tb_pkg::*;

  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned STREAM_SETTLE = 8;

  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [LEVEL_WIDTH-1:0] level;
  logic                   full;
  logic                   empty;

  logic [      WIDTH-1:0] model_queue   [$];
  int                     stream_cycles;
  logic [            1:0] mode_q;
  bit                     reset_seen;

  // Device under test
  if (USE_RAM) begin : g_ram
    mfrb_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level),
      .full     (full),
      .empty    (empty)
    );
  end else begin : g_flop
    mfrb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level),
      .full     (full),
      .empty    (empty)
    );
  end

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

  // Pick the rates of the current mode
  function automatic int unsigned push_percent(logic [1:0] current_mode);
    case (current_mode)
      MODE_FILL:   return 90;
      MODE_DRAIN:  return 15;
      MODE_STREAM: return 100;
      default:     return 50;
    endcase
  endfunction

  function automatic int unsigned pop_percent(logic [1:0] current_mode);
    case (current_mode)
      MODE_FILL:   return 15;
      MODE_DRAIN:  return 90;
      MODE_STREAM: return 100;
      default:     return 50;
    endcase
  endfunction

  initial begin
    error_count = 0;
    pop_count = 0;
    full_count = 0;
    stream_cycles = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    mode_q = MODE_RANDOM;
    reset_seen = 1'b0;
  end

  // Check outputs, update the model, drive the next cycle
  always @(posedge clk) begin
    automatic bit push = in_valid && in_ready;
    automatic bit pop = out_valid && out_ready;

    if (!rst_n) begin
      model_queue.delete();
      stream_cycles = 0;
      if (reset_seen && (in_ready || out_valid)) begin
        $display("[%s] error: transfer offered in reset", NAME);
        error_count++;
      end
      reset_seen = 1'b1;
    end else begin
      // Refuse transfers in the first cycle after reset
      if (reset_seen && (in_ready || out_valid)) begin
        $display("[%s] error: transfer offered in the first cycle after reset", NAME);
        error_count++;
      end
      reset_seen = 1'b0;

      // Compare the status with the model
      if (int'(level) != model_queue.size() || full != (model_queue.size() == DEPTH) ||
          empty != (model_queue.size() == 0)) begin
        $display("[%s] error: level %0d full %0b empty %0b, model holds %0d", NAME, level, full,
                 empty, model_queue.size());
        error_count++;
      end

      if (full) begin
        full_count++;
      end

      // Check the popped word
      if (pop) begin
        if (model_queue.size() == 0) begin
          $display("[%s] error: pop from an empty model", NAME);
          error_count++;
        end else begin
          if (out_data != model_queue[0]) begin
            $display("[%s] error: popped %h, expected %h", NAME, out_data, model_queue[0]);
            error_count++;
          end
          void'(model_queue.pop_front());
        end
        pop_count++;
      end
      if (push) begin
        model_queue.push_back(in_data);
      end

      // Demand full throughput once streaming has settled
      // A one-entry FIFO runs at half rate because in_ready is registered.
      if (mode == MODE_STREAM && mode_q == MODE_STREAM) begin
        stream_cycles++;
      end else begin
        stream_cycles = 0;
      end
      if (DEPTH > 1 && stream_cycles > STREAM_SETTLE && !(push && pop)) begin
        $display("[%s] error: stream stalled, push %0b pop %0b level %0d", NAME, push, pop, level);
        error_count++;
      end
    end
    mode_q <= mode;

    // Hold an offered word until it is taken, also across reset
    if (!in_valid || push) begin
      in_valid <= chance(push_percent(mode));
      in_data  <= random_word();
    end
    out_ready <= chance(pop_percent(mode));
  end

endmodule
