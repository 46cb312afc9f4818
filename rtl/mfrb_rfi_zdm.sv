// RFI zero-DM buffers and second pass

module mfrb_rfi_zdm
  import mfrb_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 4,
  parameter int unsigned OUT_DEPTH = 4,
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1),
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1),
  localparam int unsigned ITEM_W = $bits(fe_desc_t) + BANK_W + 1,
  localparam int unsigned DC_W = STAT_W + 2,
  localparam int unsigned CELL_W = DC_W + STAT_W + 1,
  localparam int unsigned BUFFER_ADDR_W = 1 + FE_BEAT_W,
  localparam int unsigned BUFFER_WORD_W = FE_LANES * CELL_W
) (
  input logic clk,
  input logic rst_n,
  input logic ctrl_all_clear,

  // Admission
  input  logic                     admit_zdm_desc_s0,
  input  fe_desc_t                 admit_zdm_desc,
  input  logic     [FE_BEAT_W-1:0] admit_zdm_beat_s0,
  output logic                     zdm_admit_desc_ok,
  output logic                     zdm_admit_beat_ok,
  output logic                     zdm_admit_buffer,
  input  logic     [   BANK_W-1:0] sel_bank_s1,
  input  logic     [NUM_BANKS-1:0] cfg_zdm_en,

  // Clipped deviations from the statistics pipeline
  input logic                             stat_zdm_valid_s4,
  input logic                             stat_zdm_buffer_s4,
  input logic [FE_BEAT_W-1:0]             stat_zdm_beat_s4,
  input logic [   BANK_W-1:0]             stat_zdm_bank_s4,
  input logic [ FE_LANES-1:0][  DC_W-1:0] stat_zdm_dev_s4,
  input logic [ FE_LANES-1:0][STAT_W-1:0] stat_zdm_scale_s4,
  input logic [ FE_LANES-1:0]             stat_zdm_masked_s4,

  // Spectrum buffer RAM
  output logic                     buffer_ram_re,
  output logic [BUFFER_ADDR_W-1:0] buffer_ram_raddr,
  input  logic [BUFFER_WORD_W-1:0] buffer_ram_rdata,
  output logic                     buffer_ram_we,
  output logic [BUFFER_ADDR_W-1:0] buffer_ram_waddr,
  output logic [BUFFER_WORD_W-1:0] buffer_ram_wdata,

  // Item queue
  output logic              zdm_queue_valid,
  output logic [ITEM_W-1:0] zdm_queue_item,
  input  logic              queue_zdm_valid,
  input  logic [ITEM_W-1:0] queue_zdm_item,
  output logic              zdm_queue_pop,

  // Output FIFO
  output logic                        zdm_out_valid,
  output rfi_beat_t                   zdm_out_beat,
  input  logic      [OUT_LEVEL_W-1:0] out_zdm_level,
  input  logic                        out_zdm_empty,

  output logic zdm_ctrl_idle
);

  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned PAIR_W = DC_W + 1;
  localparam int unsigned LANE_SUM_W = DC_W + 2;
  localparam int unsigned SUM_W = DC_W + CHAN_W;
  localparam int unsigned EXCESS_W = DC_W + 1;
  localparam logic [FE_BEAT_W-1:0] BEAT_LAST = FE_BEAT_W'(FE_BEATS - 1);

  typedef struct packed {
    fe_desc_t desc;
    logic [BANK_W-1:0] bank;
    logic buffer;
  } item_t;

  typedef struct packed {
    logic masked;
    logic [STAT_W-1:0] scale;
    logic signed [DC_W-1:0] dev;
  } cell_t;

  typedef cell_t [FE_LANES-1:0] buffer_word_t;

  // Buffer ownership
  logic write_buffer_q;
  logic next_buffer;
  logic [NUM_BUFFERS-1:0] fill_q;
  logic [NUM_BUFFERS-1:0] hold_q;
  logic [NUM_BUFFERS-1:0] fill_set;
  logic [NUM_BUFFERS-1:0] fill_clear;
  logic [NUM_BUFFERS-1:0] hold_set;
  logic [NUM_BUFFERS-1:0] hold_clear;
  logic [NUM_BUFFERS-1:0][DC_W-1:0] zero_dm_q;

  // Item queue
  logic [QUEUE_LEVEL_W-1:0] queue_used_q;
  logic desc_valid_s1;
  fe_desc_t desc_s1;
  logic desc_buffer_s1;
  item_t queue_out_item;

  // Spectrum sum
  logic sum_valid_s5;
  logic sum_valid_s6;
  logic sum_first_s5;
  logic sum_first_s6;
  logic sum_last_s5;
  logic sum_last_s6;
  logic sum_buffer_s5;
  logic sum_buffer_s6;
  logic [BANK_W-1:0] sum_bank_s5;
  logic [BANK_W-1:0] sum_bank_s6;
  logic signed [1:0][PAIR_W-1:0] sum_pair_s5;
  logic signed [LANE_SUM_W-1:0] sum_lane_s6;
  logic signed [SUM_W-1:0] sum_acc_q;
  logic signed [SUM_W-1:0] sum_acc_next;

  // Second pass
  logic drain_active_q;
  logic drain_buffer_q;
  logic [FE_BEAT_W-1:0] drain_beat_q;
  logic [DC_W-1:0] drain_zero_dm_q;
  fe_desc_t drain_desc_q;
  logic [BANK_W-1:0] drain_bank_q;
  logic credit_ok;
  logic head_ready;
  logic issue_desc;
  logic issue_read;
  logic issue_last_read;
  logic emit_valid_s1;
  logic emit_is_desc_s1;
  logic emit_last_s1;
  fe_desc_t emit_desc_s1;
  logic [BANK_W-1:0] emit_bank_s1;
  logic [DC_W-1:0] emit_zero_dm_s1;
  logic emit_valid_s2;
  logic emit_is_desc_s2;
  logic emit_last_s2;
  fe_desc_t emit_desc_s2;
  logic [BANK_W-1:0] emit_bank_s2;
  logic [DC_W-1:0] emit_zero_dm_s2;
  buffer_word_t emit_word_s2;
  rfi_beat_t emit_beat_s2;

  // Choose the buffer of the next spectrum
  assign next_buffer = !write_buffer_q;
  assign zdm_admit_buffer = write_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer_q <= 1'b1;
    end else if (ctrl_all_clear) begin
      write_buffer_q <= 1'b1;
    end else if (admit_zdm_desc_s0 && (admit_zdm_desc.kind == FE_SPECTRUM)) begin
      write_buffer_q <= next_buffer;
    end
  end

  // Admit a descriptor while the queue has room and its buffer is not being filled
  assign zdm_admit_desc_ok = (queue_used_q < QUEUE_LEVEL_W'(QUEUE_DEPTH)) &&
                             ((admit_zdm_desc.kind != FE_SPECTRUM) || !fill_q[next_buffer]);

  // Admit a beat once the previous spectrum in its buffer has read that word
  assign zdm_admit_beat_ok = !hold_q[write_buffer_q] ||
                             (drain_active_q && (drain_buffer_q == write_buffer_q) &&
                              (drain_beat_q > admit_zdm_beat_s0));

  // Track buffer ownership
  always_comb begin
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      fill_set[buffer] = admit_zdm_desc_s0 && (admit_zdm_desc.kind == FE_SPECTRUM) &&
                         (next_buffer == 1'(buffer));
      fill_clear[buffer] = sum_valid_s6 && sum_last_s6 && (sum_buffer_s6 == 1'(buffer));
      hold_set[buffer] = fill_clear[buffer];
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
    end else if ((fill_set | fill_clear | hold_set | hold_clear) != '0) begin
      fill_q <= (fill_q | fill_set) & ~fill_clear;
      hold_q <= (hold_q & ~hold_clear) | hold_set;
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

  // Queue the descriptor once its bank is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      desc_valid_s1 <= 1'b0;
    end else if (admit_zdm_desc_s0 || desc_valid_s1) begin
      desc_valid_s1 <= admit_zdm_desc_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_zdm_desc_s0) begin
      desc_s1 <= admit_zdm_desc;
      desc_buffer_s1 <= next_buffer;
    end
  end

  assign zdm_queue_valid = desc_valid_s1;
  assign zdm_queue_item  = {desc_s1, sel_bank_s1, desc_buffer_s1};
  assign queue_out_item  = item_t'(queue_zdm_item);

  // Write the clipped deviations of a beat
  always_comb begin
    buffer_word_t word;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      word[lane].masked = stat_zdm_masked_s4[lane];
      word[lane].scale = stat_zdm_scale_s4[lane];
      word[lane].dev = stat_zdm_dev_s4[lane];
    end
    buffer_ram_wdata = BUFFER_WORD_W'(word);
  end

  assign buffer_ram_we = stat_zdm_valid_s4;
  assign buffer_ram_waddr = {stat_zdm_buffer_s4, stat_zdm_beat_s4};

  // Sum the beat in two adder levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s5 <= 1'b0;
      sum_valid_s6 <= 1'b0;
    end else if (ctrl_all_clear) begin
      sum_valid_s5 <= 1'b0;
      sum_valid_s6 <= 1'b0;
    end else if (stat_zdm_valid_s4 || sum_valid_s5 || sum_valid_s6) begin
      sum_valid_s5 <= stat_zdm_valid_s4;
      sum_valid_s6 <= sum_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_zdm_valid_s4) begin
      sum_first_s5 <= stat_zdm_beat_s4 == '0;
      sum_last_s5 <= stat_zdm_beat_s4 == BEAT_LAST;
      sum_buffer_s5 <= stat_zdm_buffer_s4;
      sum_bank_s5 <= stat_zdm_bank_s4;
      sum_pair_s5[0] <= PAIR_W'($signed(stat_zdm_dev_s4[0])) + PAIR_W'($signed(stat_zdm_dev_s4[1]));
      sum_pair_s5[1] <= PAIR_W'($signed(stat_zdm_dev_s4[2])) + PAIR_W'($signed(stat_zdm_dev_s4[3]));
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_s5) begin
      sum_first_s6  <= sum_first_s5;
      sum_last_s6   <= sum_last_s5;
      sum_buffer_s6 <= sum_buffer_s5;
      sum_bank_s6   <= sum_bank_s5;
      sum_lane_s6   <= LANE_SUM_W'($signed(sum_pair_s5[0])) + LANE_SUM_W'($signed(sum_pair_s5[1]));
    end
  end

  // Accumulate the spectrum and keep its mean per buffer
  assign sum_acc_next = (sum_first_s6 ? '0 : sum_acc_q) + SUM_W'(sum_lane_s6);

  always_ff @(posedge clk) begin
    if (sum_valid_s6) begin
      sum_acc_q <= sum_acc_next;
    end
  end

  for (genvar buffer = 0; buffer < NUM_BUFFERS; buffer++) begin : g_zero_dm
    always_ff @(posedge clk) begin
      if (fill_clear[buffer]) begin
        zero_dm_q[buffer] <= cfg_zdm_en[sum_bank_s6] ? DC_W'(sum_acc_next >>> CHAN_W) : '0;
      end
    end
  end

  // Issue one descriptor or one buffer read a cycle while the output has room
  assign credit_ok = (out_zdm_level + OUT_LEVEL_W'(emit_valid_s1) + OUT_LEVEL_W'(emit_valid_s2)) <
                     OUT_LEVEL_W'(OUT_DEPTH);
  assign head_ready = queue_zdm_valid &&
                      ((queue_out_item.desc.kind != FE_SPECTRUM) || hold_q[queue_out_item.buffer]);
  assign issue_desc = !drain_active_q && head_ready && credit_ok;
  assign issue_read = drain_active_q && credit_ok;
  assign issue_last_read = issue_read && (drain_beat_q == BEAT_LAST);
  assign zdm_queue_pop = issue_desc;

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

  always_ff @(posedge clk) begin
    if (issue_desc) begin
      drain_buffer_q <= queue_out_item.buffer;
      drain_zero_dm_q <= zero_dm_q[queue_out_item.buffer];
      drain_desc_q <= queue_out_item.desc;
      drain_bank_q <= queue_out_item.bank;
    end
  end

  assign buffer_ram_re = issue_read;
  assign buffer_ram_raddr = {drain_buffer_q, drain_beat_q};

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
      emit_bank_s1 <= queue_out_item.bank;
      emit_zero_dm_s1 <= '0;
    end else if (issue_read) begin
      emit_is_desc_s1 <= 1'b0;
      emit_last_s1 <= drain_beat_q == BEAT_LAST;
      emit_desc_s1 <= drain_desc_q;
      emit_bank_s1 <= drain_bank_q;
      emit_zero_dm_s1 <= drain_zero_dm_q;
    end
  end

  // Register the buffer word before the subtract
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      emit_valid_s2 <= 1'b0;
    end else if (emit_valid_s1 || emit_valid_s2) begin
      emit_valid_s2 <= emit_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid_s1) begin
      emit_is_desc_s2 <= emit_is_desc_s1;
      emit_last_s2 <= emit_last_s1;
      emit_desc_s2 <= emit_desc_s1;
      emit_bank_s2 <= emit_bank_s1;
      emit_zero_dm_s2 <= emit_zero_dm_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid_s1 && !emit_is_desc_s1) begin
      emit_word_s2 <= buffer_word_t'(buffer_ram_rdata);
    end
  end

  // Subtract the spectrum mean from every unmasked channel
  always_comb begin
    logic signed [EXCESS_W-1:0] excess;
    excess = '0;
    emit_beat_s2 = '0;
    emit_beat_s2.is_desc = emit_is_desc_s2;
    emit_beat_s2.last = emit_last_s2;
    emit_beat_s2.desc = emit_desc_s2;
    emit_beat_s2.bank = emit_bank_s2;
    if (!emit_is_desc_s2) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        excess = EXCESS_W'($signed(emit_word_s2[lane].dev)) - EXCESS_W'($signed(emit_zero_dm_s2));
        emit_beat_s2.dev[lane] = emit_word_s2[lane].masked ? '0 : DEV_W'(excess);
        emit_beat_s2.scale[lane] = emit_word_s2[lane].scale;
      end
    end
  end

  assign zdm_out_valid = emit_valid_s2;
  assign zdm_out_beat = emit_beat_s2;

  assign zdm_ctrl_idle = (fill_q == '0) && (hold_q == '0) && (queue_used_q == '0) &&
                         !desc_valid_s1 && !drain_active_q && !emit_valid_s1 && !emit_valid_s2 &&
                         out_zdm_empty && !sum_valid_s5 && !sum_valid_s6;

endmodule
