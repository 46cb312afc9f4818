// RFI input unpacker

module mfrb_rfi_unpack
  import mfrb_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           ctrl_all_clear,
  input  logic                           ing_rfi_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The descriptor kind frames the item, so last is only checked.
  input  ing_item_t                      ing_rfi_item,
  // verilator lint_on UNUSEDSIGNAL
  output logic                           rfi_ing_ready,
  output logic                           unpack_valid,
  input  logic                           admit_unpack_ready,
  output logic                           unpack_is_desc,
  output fe_desc_t                       unpack_desc,
  output logic      [FE_BEAT_W-1:0]      unpack_beat,
  output logic      [ FE_LANES-1:0][7:0] unpack_byte,
  output logic                           unpack_ctrl_idle
);

  localparam int unsigned GROUPS = IN_BYTES / FE_LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam logic [GROUP_W-1:0] GROUP_LAST = GROUP_W'(GROUPS - 1);
  localparam int unsigned GROUP_BITS = FE_LANES * 8;

  logic                 held_valid_q;
  logic                 held_is_desc_q;
  logic [IN_DATA_W-1:0] held_data_q;
  logic [  GROUP_W-1:0] group_q;
  logic [FE_BEAT_W-1:0] beat_q;

  logic                 take_out;
  logic                 item_done;
  logic                 take_in;

  // Check the lane split
  if (IN_BYTES % FE_LANES != 0) begin : g_lane_check
    $error("input beat must hold a whole number of lane groups");
  end

  // Decode the handshakes
  assign take_out = held_valid_q && admit_unpack_ready;
  assign item_done = held_is_desc_q || (group_q == GROUP_LAST);
  assign rfi_ing_ready = !held_valid_q || (take_out && item_done);
  assign take_in = ing_rfi_valid && rfi_ing_ready;

  // Hold one input beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      held_valid_q <= 1'b0;
    end else if (take_in || (take_out && item_done)) begin
      held_valid_q <= take_in;
    end
  end

  always_ff @(posedge clk) begin
    if (take_in) begin
      held_is_desc_q <= ing_rfi_item.is_desc;
      held_data_q <= ing_rfi_item.data;
    end
  end

  // Step through the lane groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (ctrl_all_clear) begin
      group_q <= '0;
    end else if (take_out && !held_is_desc_q) begin
      group_q <= group_q + 1'b1;
    end
  end

  // Count the four-channel beats of a spectrum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (ctrl_all_clear) begin
      beat_q <= '0;
    end else if (take_out) begin
      beat_q <= held_is_desc_q ? '0 : beat_q + 1'b1;
    end
  end

  // Present the current group
  assign unpack_valid = held_valid_q;
  assign unpack_is_desc = held_is_desc_q;
  assign unpack_desc = fe_desc_t'(held_data_q[$bits(fe_desc_t)-1:0]);
  assign unpack_beat = beat_q;
  assign unpack_byte = held_data_q[group_q*GROUP_BITS+:GROUP_BITS];
  assign unpack_ctrl_idle = !held_valid_q;

endmodule
