// Normalization checker

module mfrb_norm_chk
  import mfrb_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      ctrl_all_clear,
  input logic      rfi_nrm_valid,
  input rfi_beat_t rfi_nrm_beat,
  input logic      nrm_rfi_ready,
  input logic      nrm_dec_valid,
  input nrm_beat_t nrm_dec_beat,
  input logic      dec_nrm_ready,
  input logic      nrm_ctrl_idle,
  input logic      out_push,
  input logic      out_in_ready
);

  localparam int unsigned OUT_COUNT_W = $clog2(FE_BEATS + 1);

  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
    logic [FE_LANES-1:0] dev_zero;
    logic [FE_LANES-1:0] dev_negative;
  } shadow_t;

  logic in_take;
  logic out_take;
  logic [OUT_COUNT_W-1:0] out_left_q;
  shadow_t shadow_queue[$];
  shadow_t shadow_in;
  logic expected_valid;
  shadow_t expected;

  assign in_take  = rfi_nrm_valid && nrm_rfi_ready;
  assign out_take = nrm_dec_valid && dec_nrm_ready;

  // Remember what each input beat must become
  always_comb begin
    shadow_in.is_desc = rfi_nrm_beat.is_desc;
    shadow_in.last = rfi_nrm_beat.last;
    shadow_in.desc = rfi_nrm_beat.desc;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      shadow_in.dev_zero[lane] = rfi_nrm_beat.dev[lane] == '0;
      shadow_in.dev_negative[lane] = rfi_nrm_beat.dev[lane][DEV_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_queue.delete();
    end else if (ctrl_all_clear) begin
      shadow_queue.delete();
    end else begin
      if (out_take && (shadow_queue.size() != 0)) begin
        void'(shadow_queue.pop_front());
      end
      if (in_take) begin
        shadow_queue.push_back(shadow_in);
      end
    end
  end

  always_comb begin
    expected_valid = shadow_queue.size() != 0;
    expected = expected_valid ? shadow_queue[0] : '0;
  end

  // Count the data beats still owed by the current item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_left_q <= '0;
    end else if (ctrl_all_clear) begin
      out_left_q <= '0;
    end else if (out_take) begin
      if (nrm_dec_beat.is_desc) begin
        out_left_q <= (nrm_dec_beat.desc.kind == FE_SPECTRUM) ? OUT_COUNT_W'(FE_BEATS) : '0;
      end else begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  // Handshakes hold their payload
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfi_nrm_valid && !nrm_rfi_ready |=> rfi_nrm_valid && $stable(
      rfi_nrm_beat
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    nrm_dec_valid && !dec_nrm_ready |=> nrm_dec_valid && $stable(
      nrm_dec_beat
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {nrm_rfi_ready, nrm_dec_valid, nrm_ctrl_idle}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !nrm_dec_valid);

  // Output framing
  a_out_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q == '0) |-> nrm_dec_beat.is_desc);

  a_out_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && nrm_dec_beat.is_desc |->
      nrm_dec_beat.last == (nrm_dec_beat.desc.kind != FE_SPECTRUM));

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q != '0) |->
      !nrm_dec_beat.is_desc && (nrm_dec_beat.last == (out_left_q == OUT_COUNT_W'(1))));

  // Every beat leaves once, in order, with its framing
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take |-> expected_valid && (nrm_dec_beat.is_desc == expected.is_desc) &&
                 (nrm_dec_beat.last == expected.last) && (nrm_dec_beat.desc == expected.desc));

  // Zero stays zero and the sign never flips
  for (genvar lane = 0; lane < FE_LANES; lane++) begin : g_lane
    a_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_take && expected_valid && (expected.is_desc || expected.dev_zero[lane]) |->
        nrm_dec_beat.sample[lane] == '0);

    a_sign :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_take && expected_valid && !expected.is_desc |->
        (nrm_dec_beat.sample[lane] == '0) ||
        (nrm_dec_beat.sample[lane][7] == expected.dev_negative[lane]));
  end

  // Credits keep the output FIFO from overflowing
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  // Search clear only when idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> nrm_ctrl_idle);

  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) nrm_dec_valid && !dec_nrm_ready);

  c_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) in_take && out_take);

endmodule
