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
  logic                 skid_valid_q;
  logic                 skid_is_desc_q;
  logic [IN_DATA_W-1:0] skid_data_q;
  logic [  GROUP_W-1:0] group_q;
  logic [FE_BEAT_W-1:0] beat_q;

  logic                 take_out;
  logic                 item_done;
  logic                 held_free;
  logic                 held_load;
  logic                 take_in;

  // Check the lane split
  if (IN_BYTES % FE_LANES != 0) begin : g_lane_check
    $error("input beat must hold a whole number of lane groups");
  end

  // Decode the handshakes
  // Ready comes straight from the skid register, because the admission
  // decision behind take_out is too deep to reach the ingest FIFO in the same
  // cycle. A beat that arrives while the held beat is busy waits in the skid.
  assign take_out = held_valid_q && admit_unpack_ready;
  assign item_done = held_is_desc_q || (group_q == GROUP_LAST);
  assign held_free = !held_valid_q || (take_out && item_done);
  assign rfi_ing_ready = !skid_valid_q;
  assign take_in = ing_rfi_valid && rfi_ing_ready;
  assign held_load = held_free && (skid_valid_q || take_in);

  // Hold one input beat, the skid first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      held_valid_q <= 1'b0;
    end else if (held_free) begin
      held_valid_q <= skid_valid_q || take_in;
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_is_desc_q <= skid_valid_q ? skid_is_desc_q : ing_rfi_item.is_desc;
      held_data_q <= skid_valid_q ? skid_data_q : ing_rfi_item.data;
    end
  end

  // Park a beat that the held register cannot take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q ? held_free : (take_in && !held_free)) begin
      skid_valid_q <= !skid_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take_in && !held_free) begin
      skid_is_desc_q <= ing_rfi_item.is_desc;
      skid_data_q <= ing_rfi_item.data;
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
  assign unpack_ctrl_idle = !held_valid_q && !skid_valid_q;

endmodule
