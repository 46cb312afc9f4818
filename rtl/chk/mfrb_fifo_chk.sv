// FIFO checker

module mfrb_fifo_chk #(
  parameter  int unsigned WIDTH        = 8,
  parameter  int unsigned DEPTH        = 4,
  parameter  int unsigned FILL_LATENCY = 0,
  localparam int unsigned LEVEL_WIDTH  = $clog2(DEPTH + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   in_valid,
  input logic                   in_ready,
  input logic [      WIDTH-1:0] in_data,
  input logic                   out_valid,
  input logic                   out_ready,
  input logic [      WIDTH-1:0] out_data,
  input logic [LEVEL_WIDTH-1:0] level,
  input logic                   full,
  input logic                   empty
);

  localparam int unsigned PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] PTR_LAST = PTR_WIDTH'(DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_FULL = LEVEL_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [      WIDTH-1:0] shadow_mem     [DEPTH];
  logic [  PTR_WIDTH-1:0] shadow_head_q;
  logic [  PTR_WIDTH-1:0] shadow_tail_q;
  logic [LEVEL_WIDTH-1:0] shadow_count_q;
  logic [LEVEL_WIDTH+5:0] known_controls;
  logic [      WIDTH-1:0] out_data_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Keep a shadow copy of the contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tail_q <= '0;
    end else if (push) begin
      shadow_tail_q <= (shadow_tail_q == PTR_LAST) ? '0 : shadow_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
    end else if (pop) begin
      shadow_head_q <= (shadow_head_q == PTR_LAST) ? '0 : shadow_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else if (push != pop) begin
      shadow_count_q <= push ? shadow_count_q + 1'b1 : shadow_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_mem[shadow_tail_q] <= in_data;
    end
  end

  // Keep the last output word
  always_ff @(posedge clk) begin
    if (out_valid) begin
      out_data_q <= out_data;
    end
  end

  // Compare the data words outside the properties
  // The simulator copies every variable that a property reads on each
  // evaluation, and the shadow contents were most of that copy, so the
  // properties read these one-bit results. They are public so that the
  // comparison is not folded back into the properties.
  logic out_held  /* verilator public_flat_rd */;
  logic out_in_order  /* verilator public_flat_rd */;

  assign out_held     = out_data == out_data_q;
  assign out_in_order = out_data == shadow_mem[shadow_head_q];

  // Quiet ports in reset and in the first cycle after it
  // The check starts one edge late because a reset that is low from power-up
  // has no edge in simulation and takes effect at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid);

  // Known control outputs
  assign known_controls = {in_valid, in_ready, out_valid, out_ready, level, full, empty};

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(known_controls));

  // No push when full, no pop when empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !in_ready);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);

  // Level bounds and flags
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LEVEL_FULL));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == '0));

  a_level_count :
  assert property (@(posedge clk) disable iff (!rst_n) level == shadow_count_q);

  // Output held under back-pressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && out_held);

  // Data in push order
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_in_order);

  // Output valid within the fill latency
  if (FILL_LATENCY == 0) begin : g_fill_now
    a_fill :
    assert property (@(posedge clk) disable iff (!rst_n) !empty |-> out_valid);
  end else begin : g_fill_late
    a_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
      !empty && !out_valid |-> ##[1:FILL_LATENCY] out_valid);
  end

  // Cover full and back-to-back traffic
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule
