// Decimator checker

module mfrb_decim_chk
  import mfrb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ctrl_all_clear,
    input logic                       nrm_dec_valid,
    input nrm_beat_t                  nrm_dec_beat,
    input logic                       dec_nrm_ready,
    input logic      [NUM_PASSES-1:0] dec_rw_valid,
    input dec_beat_t [NUM_PASSES-1:0] dec_rw_beat,
    input logic      [NUM_PASSES-1:0] rw_dec_ready
);

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !dec_nrm_ready && (dec_rw_valid == '0));

  // Input held under back-pressure
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    nrm_dec_valid && !dec_nrm_ready |=> nrm_dec_valid && $stable(
      nrm_dec_beat
  ));

  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
    logic                                fire;
    logic                                in_item_q;
    logic     [  FE_BEAT_W:0]            beats_q;
    logic     [NUM_BEAMS-1:0]            started_q;
    logic     [NUM_BEAMS-1:0][SEQ_W-1:0] next_q;
    fe_desc_t                            desc;
    logic                                frame_ok;
    logic                                seq_ok;
    logic                                count_ok;

    assign fire = dec_rw_valid[pass] && rw_dec_ready[pass];
    assign desc = dec_rw_beat[pass].desc;

    // Output held under back-pressure
    a_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_rw_valid[pass] && !rw_dec_ready[pass] |=>
      dec_rw_valid[pass] && $stable(
        dec_rw_beat[pass]
    ));

    // Known control fields
    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        dec_rw_valid[pass]
    ) && (!dec_rw_valid[pass] || !$isunknown(
        {dec_rw_beat[pass].is_desc, dec_rw_beat[pass].last}
    )));

    // Pass field names the stream
    a_pass_field :
    assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> dec_rw_beat[pass].pass == PASS_W'(pass));

    // Follow the item framing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_item_q <= 1'b0;
        beats_q   <= '0;
      end else if (ctrl_all_clear) begin
        in_item_q <= 1'b0;
        beats_q   <= '0;
      end else if (fire) begin
        if (dec_rw_beat[pass].is_desc) begin
          in_item_q <= desc.kind == FE_SPECTRUM;
          beats_q   <= '0;
        end else begin
          in_item_q <= !dec_rw_beat[pass].last;
          beats_q   <= beats_q + 1'b1;
        end
      end
    end

    always_comb begin
      if (!in_item_q) begin
        frame_ok = dec_rw_beat[pass].is_desc &&
                   (dec_rw_beat[pass].last == (desc.kind != FE_SPECTRUM)) &&
                   (desc.kind != 2'd3);
      end else begin
        frame_ok = !dec_rw_beat[pass].is_desc &&
                   (dec_rw_beat[pass].last == (32'(beats_q) == FE_BEATS - 1));
      end
    end

    a_framing :
    assert property (@(posedge clk) disable iff (!rst_n) fire |-> frame_ok);

    // Samples of a beam follow each other from its epoch on
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q <= '0;
        next_q <= '0;
      end else if (ctrl_all_clear) begin
        started_q <= '0;
        next_q <= '0;
      end else if (fire && dec_rw_beat[pass].is_desc) begin
        case (desc.kind)
          FE_RESYNC: begin
            started_q[desc.beam] <= 1'b1;
            next_q[desc.beam] <= desc.seq;
          end
          FE_GAP:  next_q[desc.beam] <= pass_wrap(desc.seq + SEQ_W'(desc.count), PASS_W'(pass));
          default: next_q[desc.beam] <= pass_wrap(desc.seq + 1'b1, PASS_W'(pass));
        endcase
      end
    end

    assign seq_ok = !dec_rw_beat[pass].is_desc || (desc.kind == FE_RESYNC) ||
                    !started_q[desc.beam] || (desc.seq == next_q[desc.beam]);
    assign count_ok = !dec_rw_beat[pass].is_desc || (desc.kind != FE_GAP) ||
                      ((desc.count != '0) && (32'(desc.count) <= GAP_MAX));

    a_seq_order :
    assert property (@(posedge clk) disable iff (!rst_n) fire |-> seq_ok);

    // Keep every position of the pass below 2^(SEQ_W-pass)
    a_seq_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      fire && dec_rw_beat[pass].is_desc |-> desc.seq == pass_wrap(desc.seq, PASS_W'(pass)));

    a_gap_count :
    assert property (@(posedge clk) disable iff (!rst_n) fire |-> count_ok);

    // Cover every item kind
    c_gap :
    cover property (@(posedge clk) disable iff (!rst_n)
      fire && dec_rw_beat[pass].is_desc && (desc.kind == FE_GAP));

    c_resync :
    cover property (@(posedge clk) disable iff (!rst_n)
      fire && dec_rw_beat[pass].is_desc && (desc.kind == FE_RESYNC));
  end

endmodule
