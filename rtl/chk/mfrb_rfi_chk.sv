// RFI checker

module mfrb_rfi_chk
  import mfrb_pkg::*;
#(
  localparam int unsigned DC_W = STAT_W + 2,
  localparam int unsigned STAT_DEPTH = NUM_BEAMS * FE_BEATS,
  localparam int unsigned STAT_ADDR_W = BEAM_W + FE_BEAT_W,
  localparam int unsigned BUFFER_DEPTH = 2 * FE_BEATS,
  localparam int unsigned BUFFER_ADDR_W = 1 + FE_BEAT_W
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          ctrl_all_clear,
  input logic                          ing_rfi_valid,
  input ing_item_t                     ing_rfi_item,
  input logic                          rfi_ing_ready,
  input logic                          rfi_nrm_valid,
  input rfi_beat_t                     rfi_nrm_beat,
  input logic                          nrm_rfi_ready,
  input logic                          rfi_ctrl_idle,
  input logic                          stat_ram_re,
  input logic      [  STAT_ADDR_W-1:0] stat_ram_raddr,
  input logic                          stat_ram_we,
  input logic      [  STAT_ADDR_W-1:0] stat_ram_waddr,
  input logic                          buffer_ram_re,
  input logic      [BUFFER_ADDR_W-1:0] buffer_ram_raddr,
  input logic                          buffer_ram_we,
  input logic      [BUFFER_ADDR_W-1:0] buffer_ram_waddr,
  input logic                          zdm_queue_valid,
  input logic                          queue_in_ready,
  input logic                          zdm_out_valid,
  input logic                          out_in_ready
);

  localparam int unsigned IN_COUNT_W = $clog2(IN_BEATS + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(FE_BEATS + 1);

  logic in_take;
  logic out_take;
  fe_desc_t in_desc;
  logic [IN_COUNT_W-1:0] in_left_q;
  logic [OUT_COUNT_W-1:0] out_left_q;
  logic [STAT_DEPTH-1:0] stat_pending_q;
  logic [BUFFER_DEPTH-1:0] buffer_unread_q;
  fe_desc_t desc_queue[$];
  logic desc_expected_valid;
  fe_desc_t desc_expected;

  assign in_take  = ing_rfi_valid && rfi_ing_ready;
  assign out_take = rfi_nrm_valid && nrm_rfi_ready;
  assign in_desc  = fe_desc_t'(ing_rfi_item.data[$bits(fe_desc_t)-1:0]);

  // Count the data beats still owed by the current item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_left_q <= '0;
    end else if (ctrl_all_clear) begin
      in_left_q <= '0;
    end else if (in_take) begin
      if (ing_rfi_item.is_desc) begin
        in_left_q <= (in_desc.kind == FE_SPECTRUM) ? IN_COUNT_W'(IN_BEATS) : '0;
      end else begin
        in_left_q <= in_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_left_q <= '0;
    end else if (ctrl_all_clear) begin
      out_left_q <= '0;
    end else if (out_take) begin
      if (rfi_nrm_beat.is_desc) begin
        out_left_q <= (rfi_nrm_beat.desc.kind == FE_SPECTRUM) ? OUT_COUNT_W'(FE_BEATS) : '0;
      end else begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  // Mark statistics words read but not yet written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_pending_q <= '0;
    end else if (ctrl_all_clear) begin
      stat_pending_q <= '0;
    end else begin
      if (stat_ram_we) begin
        stat_pending_q[stat_ram_waddr] <= 1'b0;
      end
      if (stat_ram_re) begin
        stat_pending_q[stat_ram_raddr] <= 1'b1;
      end
    end
  end

  // Mark buffer words written but not yet read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_unread_q <= '0;
    end else if (ctrl_all_clear) begin
      buffer_unread_q <= '0;
    end else begin
      if (buffer_ram_re) begin
        buffer_unread_q[buffer_ram_raddr] <= 1'b0;
      end
      if (buffer_ram_we) begin
        buffer_unread_q[buffer_ram_waddr] <= 1'b1;
      end
    end
  end

  // Keep the descriptors in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_queue.delete();
    end else if (ctrl_all_clear) begin
      desc_queue.delete();
    end else begin
      if (out_take && rfi_nrm_beat.is_desc && (desc_queue.size() != 0)) begin
        void'(desc_queue.pop_front());
      end
      if (in_take && ing_rfi_item.is_desc) begin
        desc_queue.push_back(in_desc);
      end
    end
  end

  always_comb begin
    desc_expected_valid = desc_queue.size() != 0;
    desc_expected = desc_expected_valid ? desc_queue[0] : '0;
  end

  // Handshakes hold their payload
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rfi_valid && !rfi_ing_ready |=> ing_rfi_valid && $stable(
      ing_rfi_item
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfi_nrm_valid && !nrm_rfi_ready |=> rfi_nrm_valid && $stable(
      rfi_nrm_beat
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rfi_ing_ready, rfi_nrm_valid, rfi_ctrl_idle}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rfi_nrm_valid);

  // Input framing
  a_in_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && (in_left_q == '0) |-> ing_rfi_item.is_desc);

  a_in_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && ing_rfi_item.is_desc |-> ing_rfi_item.last == (in_desc.kind != FE_SPECTRUM));

  a_in_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && ing_rfi_item.is_desc |-> in_desc.kind inside {FE_SPECTRUM, FE_GAP, FE_RESYNC});

  a_in_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && (in_left_q != '0) |->
      !ing_rfi_item.is_desc && (ing_rfi_item.last == (in_left_q == IN_COUNT_W'(1))));

  // Output framing
  a_out_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q == '0) |-> rfi_nrm_beat.is_desc);

  a_out_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && rfi_nrm_beat.is_desc |->
      rfi_nrm_beat.last == (rfi_nrm_beat.desc.kind != FE_SPECTRUM));

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q != '0) |->
      !rfi_nrm_beat.is_desc && (rfi_nrm_beat.last == (out_left_q == OUT_COUNT_W'(1))));

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && rfi_nrm_beat.is_desc |->
      desc_expected_valid && (rfi_nrm_beat.desc == desc_expected));

  // Output values in range
  for (genvar lane = 0; lane < FE_LANES; lane++) begin : g_lane
    a_dev_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rfi_nrm_valid && !rfi_nrm_beat.is_desc |->
        (rfi_nrm_beat.dev[lane][DEV_W-1:DC_W] == '0) ||
        (rfi_nrm_beat.dev[lane][DEV_W-1:DC_W] == '1));

    a_scale_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rfi_nrm_valid && !rfi_nrm_beat.is_desc |-> rfi_nrm_beat.scale[lane] != '0);

    a_desc_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      rfi_nrm_valid && rfi_nrm_beat.is_desc |->
        (rfi_nrm_beat.dev[lane] == '0) && (rfi_nrm_beat.scale[lane] == '0));
  end

  // No statistics word is read again before its update is written
  a_stat_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
    stat_ram_re |-> !stat_pending_q[stat_ram_raddr]);

  a_stat_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    stat_ram_we |-> stat_pending_q[stat_ram_waddr]);

  // No buffer word is overwritten before the second pass has read it
  a_buffer_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ram_we |-> !buffer_unread_q[buffer_ram_waddr]);

  a_buffer_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ram_re |-> buffer_unread_q[buffer_ram_raddr]);

  // Credits keep both FIFOs from overflowing
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) zdm_queue_valid |-> queue_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) zdm_out_valid |-> out_in_ready);

  // Search clear only when idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> rfi_ctrl_idle);

  // Cover back-pressure and same-beam spectra
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rfi_nrm_valid && !nrm_rfi_ready);

  c_in_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ing_rfi_valid && !rfi_ing_ready);

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && rfi_nrm_beat.is_desc && (rfi_nrm_beat.desc.kind == FE_RESYNC));

endmodule
