// Injector spectrum buffers and mean removal

module mfrb_inj_zdm
  import mfrb_pkg::*;
#(
  parameter int unsigned TOTAL_W = 10,
  parameter int unsigned VALUE_W = 12,
  parameter int unsigned QUEUE_DEPTH = 16,
  parameter int unsigned OUT_DEPTH = 4,
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic ctrl_all_clear,

  // Admission
  input  logic                     admit_zdm_desc_s0,
  input  fe_kind_e                 admit_zdm_kind_s0,
  input  logic     [FE_BEAT_W-1:0] admit_zdm_index_s0,
  output logic                     zdm_admit_desc_ok,
  output logic                     zdm_admit_beat_ok,
  output logic                     zdm_admit_buffer,

  // Descriptor with the zero-DM enable of its bank
  input logic     queue_push_s1,
  input fe_desc_t queue_desc_s1,
  input logic     queue_zero_dm_s1,

  // Data beats with their added totals
  input logic                              fill_valid_s8,
  input logic                              fill_buffer_s8,
  input logic [FE_BEAT_W-1:0]              fill_index_s8,
  input logic                              fill_last_s8,
  input logic [ FE_LANES-1:0][VALUE_W-1:0] fill_value_s8,
  input logic [ FE_LANES-1:0][TOTAL_W-1:0] fill_total_s8,

  // Output FIFO
  output logic                        zdm_out_valid,
  output nrm_beat_t                   zdm_out_beat,
  input  logic      [OUT_LEVEL_W-1:0] out_zdm_level,
  input  logic                        out_zdm_empty,

  output logic zdm_ctrl_idle
);

  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BUFFER_WORD_W = FE_LANES * VALUE_W;
  localparam int unsigned PAIR_W = TOTAL_W + 1;
  localparam int unsigned LANE_SUM_W = TOTAL_W + 2;
  localparam int unsigned POWER_W = TOTAL_W + CHAN_W;
  localparam int unsigned PHASE_W = CHAN_W + 3;
  localparam int unsigned SAMPLE_W = 8;
  localparam logic [FE_BEAT_W-1:0] BEAT_LAST = FE_BEAT_W'(FE_BEATS - 1);
  localparam logic signed [VALUE_W-1:0] SAMPLE_MAX = VALUE_W'(127);
  localparam logic signed [VALUE_W-1:0] SAMPLE_MIN = -VALUE_W'(128);

  typedef struct packed {
    fe_desc_t desc;
    logic buffer;
    logic zero_dm;
  } item_t;

  // Buffer ownership
  logic write_buffer_q;
  logic next_buffer;
  logic [NUM_BUFFERS-1:0] fill_q;
  logic [NUM_BUFFERS-1:0] hold_q;
  logic [NUM_BUFFERS-1:0] fill_set;
  logic [NUM_BUFFERS-1:0] fill_clear;
  logic [NUM_BUFFERS-1:0] hold_clear;
  logic [NUM_BUFFERS-1:0][POWER_W-1:0] power_q;

  // Item queue
  logic [QUEUE_LEVEL_W-1:0] queue_used_q;
  logic queue_buffer_s1;
  logic queue_out_valid;
  item_t queue_out_item;

  // verilator lint_off UNUSEDSIGNAL
  // Admission counts the queue entries, so its status outputs are only checked.
  logic queue_in_ready;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic queue_full;
  logic queue_empty;
  // verilator lint_on UNUSEDSIGNAL

  // Spectrum sum
  logic sum_valid_s9;
  logic sum_valid_s10;
  logic sum_first_s9;
  logic sum_first_s10;
  logic sum_last_s9;
  logic sum_last_s10;
  logic sum_buffer_s9;
  logic sum_buffer_s10;
  logic [1:0][PAIR_W-1:0] sum_pair_s9;
  logic [LANE_SUM_W-1:0] sum_lane_s10;
  logic [POWER_W-1:0] sum_acc_q;
  logic [POWER_W-1:0] sum_acc_next;

  // Drain
  logic drain_active_q;
  logic drain_buffer_q;
  logic [FE_BEAT_W-1:0] drain_beat_q;
  fe_desc_t drain_desc_q;
  logic [TOTAL_W-1:0] drain_quotient_q;
  logic [FE_LANES:1][PHASE_W-1:0] drain_step_q;
  logic [CHAN_W-1:0] drain_phase_q;
  logic [FE_LANES:0][PHASE_W-1:0] drain_partial;
  logic [POWER_W-1:0] head_power;
  logic [CHAN_W-1:0] head_rest;
  logic credit_ok;
  logic head_ready;
  logic issue_desc;
  logic issue_read;
  logic issue_last_read;
  logic emit_valid_s1;
  logic emit_is_desc_s1;
  logic emit_last_s1;
  fe_desc_t emit_desc_s1;
  logic [FE_LANES-1:0][TOTAL_W-1:0] emit_share_s1;
  logic [FE_LANES-1:0][VALUE_W-1:0] emit_value_s1;
  logic [BUFFER_WORD_W-1:0] buffer_rdata;

  // Choose the buffer of the next spectrum
  assign next_buffer = !write_buffer_q;
  assign zdm_admit_buffer = write_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer_q <= 1'b1;
    end else if (ctrl_all_clear) begin
      write_buffer_q <= 1'b1;
    end else if (admit_zdm_desc_s0 && (admit_zdm_kind_s0 == FE_SPECTRUM)) begin
      write_buffer_q <= next_buffer;
    end
  end

  // Admit a descriptor while the queue has room and its buffer is not being filled
  assign zdm_admit_desc_ok = (queue_used_q < QUEUE_LEVEL_W'(QUEUE_DEPTH)) &&
                             ((admit_zdm_kind_s0 != FE_SPECTRUM) || !fill_q[next_buffer]);

  // Admit a beat once the previous spectrum in its buffer has read that word
  assign zdm_admit_beat_ok = !hold_q[write_buffer_q] ||
                             (drain_active_q && (drain_buffer_q == write_buffer_q) &&
                              (drain_beat_q > admit_zdm_index_s0));

  // Track buffer ownership
  always_comb begin
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      fill_set[buffer] = admit_zdm_desc_s0 && (admit_zdm_kind_s0 == FE_SPECTRUM) &&
                         (next_buffer == 1'(buffer));
      fill_clear[buffer] = sum_valid_s10 && sum_last_s10 && (sum_buffer_s10 == 1'(buffer));
      hold_clear[buffer] = issue_last_read && (drain_buffer_q == 1'(buffer));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      hold_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_q <= '0;
      hold_q <= '0;
    end else if ((fill_set | fill_clear | hold_clear) != '0) begin
      fill_q <= (fill_q | fill_set) & ~fill_clear;
      hold_q <= (hold_q & ~hold_clear) | fill_clear;
    end
  end

  // Count queue entries from admission to pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= '0;
    end else if (ctrl_all_clear) begin
      queue_used_q <= '0;
    end else if (admit_zdm_desc_s0 != issue_desc) begin
      queue_used_q <= admit_zdm_desc_s0 ? queue_used_q + 1'b1 : queue_used_q - 1'b1;
    end
  end

  // Remember the buffer of the descriptor until its bank is known
  always_ff @(posedge clk) begin
    if (admit_zdm_desc_s0) begin
      queue_buffer_s1 <= next_buffer;
    end
  end

  mfrb_fifo #(
    .WIDTH($bits(item_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (queue_push_s1),
    .in_ready (queue_in_ready),
    .in_data  ({queue_desc_s1, queue_buffer_s1, queue_zero_dm_s1}),
    .out_valid(queue_out_valid),
    .out_ready(issue_desc),
    .out_data (queue_out_item),
    .level    (queue_level),
    .full     (queue_full),
    .empty    (queue_empty)
  );

  // Sum the totals of a beat in two adder levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s9  <= 1'b0;
      sum_valid_s10 <= 1'b0;
    end else if (ctrl_all_clear) begin
      sum_valid_s9  <= 1'b0;
      sum_valid_s10 <= 1'b0;
    end else if (fill_valid_s8 || sum_valid_s9 || sum_valid_s10) begin
      sum_valid_s9  <= fill_valid_s8;
      sum_valid_s10 <= sum_valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid_s8) begin
      sum_first_s9 <= fill_index_s8 == '0;
      sum_last_s9 <= fill_last_s8;
      sum_buffer_s9 <= fill_buffer_s8;
      sum_pair_s9[0] <= PAIR_W'(fill_total_s8[0]) + PAIR_W'(fill_total_s8[1]);
      sum_pair_s9[1] <= PAIR_W'(fill_total_s8[2]) + PAIR_W'(fill_total_s8[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_s9) begin
      sum_first_s10  <= sum_first_s9;
      sum_last_s10   <= sum_last_s9;
      sum_buffer_s10 <= sum_buffer_s9;
      sum_lane_s10   <= LANE_SUM_W'(sum_pair_s9[0]) + LANE_SUM_W'(sum_pair_s9[1]);
    end
  end

  // Accumulate the spectrum and keep its sum per buffer
  assign sum_acc_next = (sum_first_s10 ? '0 : sum_acc_q) + POWER_W'(sum_lane_s10);

  always_ff @(posedge clk) begin
    if (sum_valid_s10) begin
      sum_acc_q <= sum_acc_next;
    end
  end

  for (genvar buffer = 0; buffer < NUM_BUFFERS; buffer++) begin : g_power
    always_ff @(posedge clk) begin
      if (fill_clear[buffer]) begin
        power_q[buffer] <= sum_acc_next;
      end
    end
  end

  // Store the sums of sample and total
  mfrb_ram_1r1w #(
    .DEPTH(NUM_BUFFERS * FE_BEATS),
    .WIDTH(BUFFER_WORD_W)
  ) u_buffer (
    .clk  (clk),
    .re   (issue_read),
    .raddr({drain_buffer_q, drain_beat_q}),
    .rdata(buffer_rdata),
    .we   (fill_valid_s8),
    .waddr({fill_buffer_s8, fill_index_s8}),
    .wdata(BUFFER_WORD_W'(fill_value_s8))
  );

  // Issue one descriptor or one buffer read a cycle while the output has room
  assign credit_ok = (out_zdm_level + OUT_LEVEL_W'(emit_valid_s1)) < OUT_LEVEL_W'(OUT_DEPTH);
  assign head_ready = queue_out_valid &&
                      ((queue_out_item.desc.kind != FE_SPECTRUM) || hold_q[queue_out_item.buffer]);
  assign issue_desc = !drain_active_q && head_ready && credit_ok;
  assign issue_read = drain_active_q && credit_ok;
  assign issue_last_read = issue_read && (drain_beat_q == BEAT_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      drain_active_q <= 1'b0;
    end else if (issue_desc || issue_last_read) begin
      drain_active_q <= issue_desc && (queue_out_item.desc.kind == FE_SPECTRUM);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beat_q <= '0;
    end else if (ctrl_all_clear) begin
      drain_beat_q <= '0;
    end else if (issue_read) begin
      drain_beat_q <= drain_beat_q + 1'b1;
    end
  end

  // Split the removed sum into a whole share and a remainder per channel
  assign head_power = queue_out_item.zero_dm ? power_q[queue_out_item.buffer] : '0;
  assign head_rest  = head_power[CHAN_W-1:0];

  always_ff @(posedge clk) begin
    if (issue_desc) begin
      drain_buffer_q <= queue_out_item.buffer;
      drain_desc_q <= queue_out_item.desc;
      drain_quotient_q <= TOTAL_W'(head_power >> CHAN_W);
      drain_step_q[1] <= PHASE_W'(head_rest);
      drain_step_q[2] <= PHASE_W'(head_rest) << 1;
      drain_step_q[3] <= PHASE_W'(head_rest) + (PHASE_W'(head_rest) << 1);
      drain_step_q[4] <= PHASE_W'(head_rest) << 2;
    end
  end

  // The phase is (rest * c) mod C for the first channel of the beat. Channel
  // c gets one more than the quotient where rest * (c + 1) passes a multiple
  // of C, which needs no product.
  always_comb begin
    drain_partial[0] = PHASE_W'(drain_phase_q);
    for (int step = 1; step <= FE_LANES; step++) begin
      drain_partial[step] = PHASE_W'(drain_phase_q) + drain_step_q[step];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_desc) begin
      drain_phase_q <= '0;
    end else if (issue_read) begin
      drain_phase_q <= drain_partial[FE_LANES][CHAN_W-1:0];
    end
  end

  // Register what leaves in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      emit_valid_s1 <= 1'b0;
    end else if (issue_desc || issue_read || emit_valid_s1) begin
      emit_valid_s1 <= issue_desc || issue_read;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_desc) begin
      emit_is_desc_s1 <= 1'b1;
      emit_last_s1 <= queue_out_item.desc.kind != FE_SPECTRUM;
      emit_desc_s1 <= queue_out_item.desc;
      emit_share_s1 <= '0;
    end else if (issue_read) begin
      emit_is_desc_s1 <= 1'b0;
      emit_last_s1 <= drain_beat_q == BEAT_LAST;
      emit_desc_s1 <= drain_desc_q;
      for (int lane = 0; lane < FE_LANES; lane++) begin
        emit_share_s1[lane] <= drain_quotient_q +
            TOTAL_W'(drain_partial[lane+1][PHASE_W-1:CHAN_W] != drain_partial[lane][PHASE_W-1:CHAN_W]);
      end
    end
  end

  // Remove the share and clamp
  assign emit_value_s1 = buffer_rdata;

  always_comb begin
    logic signed [VALUE_W-1:0] result;
    result = '0;
    zdm_out_beat = '0;
    zdm_out_beat.is_desc = emit_is_desc_s1;
    zdm_out_beat.last = emit_last_s1;
    zdm_out_beat.desc = emit_desc_s1;
    if (!emit_is_desc_s1) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        result = $signed(emit_value_s1[lane]) - $signed(VALUE_W'(emit_share_s1[lane]));
        if (result > SAMPLE_MAX) begin
          zdm_out_beat.sample[lane] = SAMPLE_W'(SAMPLE_MAX);
        end else if (result < SAMPLE_MIN) begin
          zdm_out_beat.sample[lane] = SAMPLE_W'(SAMPLE_MIN);
        end else begin
          zdm_out_beat.sample[lane] = SAMPLE_W'(result);
        end
      end
    end
  end

  assign zdm_out_valid = emit_valid_s1;

  assign zdm_ctrl_idle = (fill_q == '0) && (hold_q == '0) && (queue_used_q == '0) &&
                         !drain_active_q && !emit_valid_s1 && out_zdm_empty &&
                         !sum_valid_s9 && !sum_valid_s10;

endmodule
