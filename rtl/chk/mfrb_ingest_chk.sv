// Ingest checker

module mfrb_ingest_chk
  import mfrb_pkg::*;
(
  input logic                              clk,
  input logic                              rst_n,
  input logic                              ctrl_all_halt,
  input logic                              ctrl_all_clear,
  input logic                              ctrl_ing_enable,
  input logic                              ctrl_ing_commit_hold,
  input logic        [      IN_DATA_W-1:0] s_axis_tdata,
  input logic                              s_axis_tvalid,
  input logic                              s_axis_tready,
  input logic                              s_axis_tlast,
  input logic                              ing_rfi_valid,
  input ing_item_t                         ing_rfi_item,
  input logic                              rfi_ing_ready,
  input logic                              ing_out_resync_valid,
  input rec_resync_t                       ing_out_resync,
  input logic                              out_ing_resync_ready,
  input ing_event_t                        ing_ctrl_event,
  input logic        [          SEQ_W-1:0] ing_ctrl_newest_seq,
  input logic                              ing_ctrl_newest_valid,
  input logic        [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_level,
  input logic        [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_hwm,
  input logic                              ing_ctrl_commit_ack,
  input logic                              ing_ctrl_idle,
  input logic                              skid_hdr_valid,
  input logic        [      IN_DATA_W-1:0] skid_hdr_data,
  input logic                              skid_hdr_last,
  input logic                              hdr_skid_ready,
  input logic                              skid_idle,
  input logic                              fifo_wr_valid,
  input logic                              hdr_fifo_valid,
  input logic                              seq_fifo_valid,
  input logic                              seq_fifo_commit,
  input logic                              seq_fifo_rollback,
  input logic                              seq_resync_valid,
  input logic                              resync_drop
);

  localparam int unsigned DESC_W = $bits(fe_desc_t);
  localparam logic [IN_FIFO_LEVEL_W-1:0] LEVEL_FULL = IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH);
  localparam int unsigned COUNT_W = $clog2(IN_BEATS + 1);
  localparam int unsigned OUTCOME_LATENCY = 2;

  typedef enum logic [1:0] {
    CHK_HEADER,
    CHK_GOOD,
    CHK_TO_LAST
  } frame_e;

  logic                           take;
  logic                           port_take;
  in_hdr_t                        header;
  logic                           header_good;
  logic                           close_now;
  logic     [                2:0] outcome_count;
  logic                           rfi_take;
  fe_desc_t                       desc;
  logic                           desc_beam_ok;
  logic                           desc_shape_ok;
  logic                           desc_order_ok;
  logic                           data_shape_ok;

  logic                           fields_unused;
  logic     [OUTCOME_LATENCY-1:0] clear_recent_q;
  logic                           port_boundary_q;
  logic     [                1:0] buffered_q;
  logic     [                1:0] late_q;
  logic                           late_head;
  frame_e                         frame_q;
  logic     [        COUNT_W-1:0] frame_beat_q;
  logic     [        COUNT_W-1:0] item_left_q;
  logic     [      NUM_BEAMS-1:0] beam_open_q;
  logic     [          SEQ_W-1:0] beam_next_q     [NUM_BEAMS];
  logic                           acked_q;

  // Count the beats waiting in the input buffer
  assign port_take = s_axis_tvalid && s_axis_tready;
  assign take = skid_hdr_valid && hdr_skid_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_boundary_q <= 1'b1;
      buffered_q <= '0;
    end else begin
      if (port_take) begin
        port_boundary_q <= s_axis_tlast;
      end
      buffered_q <= buffered_q + 2'(port_take) - 2'(take);
    end
  end

  // Count the waiting beats taken since the commit hold rose
  assign late_head = late_q == buffered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (!ctrl_ing_commit_hold) begin
      late_q <= '0;
    end else begin
      late_q <= late_q + 2'(port_take) - 2'(take && late_head);
    end
  end

  // Model the packet framing behind the input buffer
  assign header = in_hdr_t'(skid_hdr_data);
  assign fields_unused = ^{header.reserved, header.flags, header.seq, desc.flags};
  assign header_good = (header.magic == HDR_MAGIC) && (header.version == HDR_VERSION) &&
                       (32'(header.beam) < NUM_BEAMS) &&
                       (32'(header.num_channels) == NUM_CHANNELS);

  always_comb begin
    close_now = 1'b0;
    if (take) begin
      case (frame_q)
        CHK_HEADER: close_now = skid_hdr_last || !header_good;
        CHK_GOOD:   close_now = skid_hdr_last || (32'(frame_beat_q) == IN_BEATS - 1);
        default:    close_now = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= CHK_HEADER;
      frame_beat_q <= '0;
    end else if (ctrl_all_clear) begin
      frame_q <= CHK_HEADER;
      frame_beat_q <= '0;
    end else if (take) begin
      case (frame_q)
        CHK_HEADER: begin
          frame_beat_q <= '0;
          if (!skid_hdr_last) begin
            frame_q <= header_good ? CHK_GOOD : CHK_TO_LAST;
          end
        end
        CHK_GOOD: begin
          frame_beat_q <= frame_beat_q + 1'b1;
          if (skid_hdr_last) begin
            frame_q <= CHK_HEADER;
          end else if (32'(frame_beat_q) == IN_BEATS - 1) begin
            frame_q <= CHK_TO_LAST;
          end
        end
        default: begin
          if (skid_hdr_last) begin
            frame_q <= CHK_HEADER;
          end
        end
      endcase
    end
  end

  // Remember a recent search clear, which drops decisions in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_recent_q <= '0;
    end else if (ctrl_all_clear || (clear_recent_q != '0)) begin
      clear_recent_q <= {clear_recent_q[OUTCOME_LATENCY-2:0], ctrl_all_clear};
    end
  end

  // Count the outcome strobes of one cycle
  assign outcome_count = 3'(ing_ctrl_event.hdr_err) + 3'(ing_ctrl_event.beam_err) +
                         3'(ing_ctrl_event.len_err) + 3'(ing_ctrl_event.dup) +
                         3'(ing_ctrl_event.jump) + 3'(ing_ctrl_event.spectrum) +
                         3'(ing_ctrl_event.flagged);

  // Check the items handed to RFI
  assign rfi_take = ing_rfi_valid && rfi_ing_ready;
  assign desc = fe_desc_t'(ing_rfi_item.data[DESC_W-1:0]);
  assign desc_beam_ok = 32'(desc.beam) < NUM_BEAMS;

  always_comb begin
    desc_shape_ok = ing_rfi_item.is_desc && desc_beam_ok &&
                    (ing_rfi_item.data[IN_DATA_W-1:DESC_W] == '0);
    desc_order_ok = 1'b1;
    case (desc.kind)
      FE_SPECTRUM: begin
        desc_shape_ok = desc_shape_ok && !ing_rfi_item.last && (desc.count == GAP_W'(1));
        desc_order_ok = beam_open_q[desc.beam] && (desc.seq == beam_next_q[desc.beam]);
      end
      FE_GAP: begin
        desc_shape_ok = desc_shape_ok && ing_rfi_item.last && (desc.count != '0) &&
                        (32'(desc.count) <= GAP_MAX);
        desc_order_ok = beam_open_q[desc.beam] && (desc.seq == beam_next_q[desc.beam]);
      end
      FE_RESYNC: desc_shape_ok = desc_shape_ok && ing_rfi_item.last;
      default:   desc_shape_ok = 1'b0;
    endcase
    data_shape_ok = !ing_rfi_item.is_desc && (ing_rfi_item.last == (item_left_q == COUNT_W'(1)));
  end

  // Follow every beam through the item stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_left_q <= '0;
      beam_open_q <= '0;
    end else if (ctrl_all_clear) begin
      item_left_q <= '0;
      beam_open_q <= '0;
    end else if (rfi_take) begin
      if (item_left_q != '0) begin
        item_left_q <= item_left_q - 1'b1;
      end else if (desc_beam_ok) begin
        case (desc.kind)
          FE_SPECTRUM: begin
            item_left_q <= COUNT_W'(IN_BEATS);
            beam_next_q[desc.beam] <= desc.seq + 1'b1;
          end
          FE_GAP: beam_next_q[desc.beam] <= desc.seq + SEQ_W'(desc.count);
          default: begin
            beam_open_q[desc.beam] <= 1'b1;
            beam_next_q[desc.beam] <= desc.seq;
          end
        endcase
      end
    end
  end

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !ing_rfi_valid &&
                   !ing_out_resync_valid && !ing_ctrl_commit_ack);

  // Known control outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_tready,
        ing_rfi_valid,
        ing_out_resync_valid,
        ing_ctrl_event,
        ing_ctrl_newest_valid,
        ing_ctrl_fifo_level,
        ing_ctrl_fifo_hwm,
        ing_ctrl_commit_ack,
        ing_ctrl_idle,
        fifo_wr_valid
      }
  ));

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rfi_valid |-> !$isunknown(ing_rfi_item));

  // Stream payloads held under back-pressure
  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));

  a_rfi_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rfi_valid && !rfi_ing_ready && !ctrl_all_clear |=> ing_rfi_valid && $stable(
      ing_rfi_item
  ));

  a_resync_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_out_resync_valid && !out_ing_resync_ready && !ctrl_all_clear |=>
      ing_out_resync_valid && $stable(
      ing_out_resync
  ));

  // Intake closed at a packet boundary one cycle after the halt or disable,
  // and open again from the cycle after the search clear
  a_halt_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) port_boundary_q && $past(
      (ctrl_all_halt && !ctrl_all_clear) || !ctrl_ing_enable
  ) |-> !s_axis_tready);

  // Input buffer of two beats, passing a beat straight on when empty
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffered_q <= 2'd2 && ((buffered_q == 2'd2) -> !s_axis_tready));

  a_buffer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) skid_idle == (buffered_q == '0));

  a_buffer_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_idle && skid_hdr_valid |-> port_take && (skid_hdr_data == s_axis_tdata) &&
      (skid_hdr_last == s_axis_tlast));

  a_buffer_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> skid_idle);

  // Header taken during a commit hold not passed on before the hold ends
  a_hold_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ing_commit_hold && late_head && (frame_q == CHK_HEADER) |-> !take);

  // FIFO never written when full
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_wr_valid |-> ing_ctrl_fifo_level != LEVEL_FULL);

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_ctrl_fifo_level <= LEVEL_FULL && ing_ctrl_fifo_hwm <= LEVEL_FULL);

  a_fifo_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(hdr_fifo_valid && seq_fifo_valid));

  a_fifo_rollback_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_fifo_rollback |-> !fifo_wr_valid && !seq_fifo_commit);

  a_resync_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) resync_drop |-> seq_resync_valid);

  // Every packet gets exactly one outcome, two cycles after it is decided
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_count <= 3'd1);

  a_outcome_timing :
  assert property (@(posedge clk) disable iff (!rst_n || (clear_recent_q != '0))
    (outcome_count != '0) == $past(
      close_now, OUTCOME_LATENCY
  ));

  // Commit acknowledge only under the hold and while nothing leaves the buffer
  a_ack_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_ctrl_commit_ack |-> ctrl_ing_commit_hold && !take);

  // Keep the newest sequence number from the acknowledge until a header taken
  // after the hold could have moved it
  // A header is decided at the earliest in the cycle after it leaves the
  // buffer, so a change up to that cycle belongs to a header that was already
  // behind the buffer when the acknowledge came.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      acked_q <= 1'b0;
    end else if (ing_ctrl_commit_ack) begin
      acked_q <= 1'b1;
    end else if (!ctrl_ing_commit_hold && take && (frame_q == CHK_HEADER)) begin
      acked_q <= 1'b0;
    end
  end

  a_ack_settled :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    acked_q |-> $stable(ing_ctrl_newest_seq) && $stable(ing_ctrl_newest_valid));

  a_ack_final :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ctrl_commit_ack && $past(
      ing_ctrl_commit_ack
  ) |-> $stable(
      ing_ctrl_newest_seq
  ) && $stable(
      ing_ctrl_newest_valid
  ));

  // Descriptors well formed and in sequence per beam
  a_desc_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfi_take && (item_left_q == '0) |-> desc_shape_ok);

  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfi_take && (item_left_q == '0) && desc_shape_ok |-> desc_order_ok);

  a_data_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfi_take && (item_left_q != '0) |-> data_shape_ok);

  // Resync records carry their kind
  a_resync_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_out_resync_valid |-> ing_out_resync.head.kind == REC_RESYNC);

  // Cover the interesting outcomes
  c_gap :
  cover property (@(posedge clk) disable iff (!rst_n) ing_ctrl_event.gap_samples != '0);

  c_lag :
  cover property (@(posedge clk) disable iff (!rst_n) ing_ctrl_event.lag_samples != '0);

  c_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) seq_fifo_rollback);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) ing_ctrl_fifo_level == LEVEL_FULL);

endmodule
