// Output framing checker

module mfrb_out_chk
  import mfrb_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctrl_all_halt,
    input logic                            ctrl_all_clear,
    input logic                            cq_out_trigger_valid,
    input rec_trigger_t                    cq_out_trigger,
    input logic                            out_cq_trigger_ready,
    input logic                            dma_out_cutout_valid,
    input rec_cutout_t                     dma_out_cutout,
    input logic                            out_dma_cutout_ready,
    input logic                            ing_out_resync_valid,
    input rec_resync_t                     ing_out_resync,
    input logic                            out_ing_resync_ready,
    input logic                            cq_out_candidate_valid,
    input rec_candidate_t                  cq_out_candidate,
    input logic                            out_cq_candidate_ready,
    input logic           [OUT_DATA_W-1:0] m_axis_tdata,
    input logic                            m_axis_tvalid,
    input logic                            m_axis_tready,
    input logic                            m_axis_tlast,
    input logic                            out_ctrl_idle
);

  localparam int unsigned WORD_W = 3;
  localparam int unsigned KIND_LSB = 56;
  localparam int unsigned FLAG_BITS = 3;

  logic                   word_taken;
  logic                   take_trigger;
  logic                   take_cutout;
  logic                   take_resync;
  logic                   take_candidate;
  logic                   any_take;
  rec_kind_e              word_kind;
  logic      [WORD_W-1:0] kind_words;
  logic      [WORD_W-1:0] record_words;
  logic                   word_last;
  logic                   unused_bits_zero;

  rec_kind_e              kind_q;
  logic      [WORD_W-1:0] word_q;

  // Follow the records word by word
  assign word_taken = m_axis_tvalid && m_axis_tready;
  assign word_kind  = rec_kind_e'(m_axis_tdata[KIND_LSB+:8]);

  function automatic logic [WORD_W-1:0] words_of(rec_kind_e kind);
    case (kind)
      REC_CANDIDATE: return WORD_W'($bits(rec_candidate_t) / OUT_DATA_W);
      REC_TRIGGER:   return WORD_W'($bits(rec_trigger_t) / OUT_DATA_W);
      REC_RESYNC:    return WORD_W'($bits(rec_resync_t) / OUT_DATA_W);
      REC_CUTOUT:    return WORD_W'($bits(rec_cutout_t) / OUT_DATA_W);
      default:       return '0;
    endcase
  endfunction

  assign kind_words = words_of(word_kind);
  assign record_words = (word_q == '0) ? kind_words : words_of(kind_q);
  assign word_last = (word_q + 1'b1) == record_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= REC_CANDIDATE;
      word_q <= '0;
    end else if (word_taken) begin
      if (word_q == '0) begin
        kind_q <= word_kind;
      end
      word_q <= m_axis_tlast ? '0 : word_q + 1'b1;
    end
  end

  // Check the unused bits of the current word
  always_comb begin
    unused_bits_zero = 1'b1;
    case ((word_q == '0) ? word_kind : kind_q)
      REC_CANDIDATE: begin
        if (word_q == WORD_W'(1)) begin
          unused_bits_zero = (m_axis_tdata[15:8+FLAG_BITS] == '0) &&
                             (m_axis_tdata[7:NUM_PASSES] == '0);
        end else if (word_q >= WORD_W'(2)) begin
          unused_bits_zero = m_axis_tdata[63:60] == '0;
        end
      end
      REC_TRIGGER: begin
        if (word_q == WORD_W'(1)) begin
          unused_bits_zero = (m_axis_tdata[31:24+FLAG_BITS] == '0) && (m_axis_tdata[15:0] == '0);
        end
      end
      REC_RESYNC: begin
        if (word_q == WORD_W'(1)) begin
          unused_bits_zero = m_axis_tdata[55:48] == '0;
        end
      end
      REC_CUTOUT: begin
        if (word_q == WORD_W'(2)) begin
          unused_bits_zero = m_axis_tdata[47:32] == '0;
        end
      end
      default: unused_bits_zero = 1'b1;
    endcase
  end

  // Decode the source handshakes
  assign take_trigger = cq_out_trigger_valid && out_cq_trigger_ready;
  assign take_cutout = dma_out_cutout_valid && out_dma_cutout_ready;
  assign take_resync = ing_out_resync_valid && out_ing_resync_ready;
  assign take_candidate = cq_out_candidate_valid && out_cq_candidate_ready;
  assign any_take = take_trigger || take_cutout || take_resync || take_candidate;

  // Quiet port in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // Known control outputs and payload
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axis_tvalid,
        out_ctrl_idle,
        out_cq_trigger_ready,
        out_dma_cutout_ready,
        out_ing_resync_ready,
        out_cq_candidate_ready
      }
  ));

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ));

  // Payload held under back-pressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  // Record kind known and tlast on the last word only
  a_kind_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && (word_q == '0) |-> kind_words != '0);

  a_tlast_exact :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == word_last);

  a_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> unused_bits_zero);

  // One record at a time, started between records
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_trigger, take_cutout, take_resync, take_candidate}
  ));

  a_take_between :
  assert property (@(posedge clk) disable iff (!rst_n) any_take |-> !m_axis_tvalid);

  a_take_shows :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_take |=> m_axis_tvalid && (word_q == '0));

  a_halt_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_halt |-> !any_take);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) out_ctrl_idle == !m_axis_tvalid);

  // Priority trigger, cut-out, resync, candidate
  a_priority_cutout :
  assert property (@(posedge clk) disable iff (!rst_n) take_cutout |-> !cq_out_trigger_valid);

  a_priority_resync :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_resync |-> !cq_out_trigger_valid && !dma_out_cutout_valid);

  a_priority_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_candidate |-> !cq_out_trigger_valid && !dma_out_cutout_valid && !ing_out_resync_valid);

  // Sources hold their records until taken
  a_trigger_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_out_trigger_valid && !out_cq_trigger_ready && !ctrl_all_clear |=>
      cq_out_trigger_valid && $stable(
      cq_out_trigger
  ));

  a_cutout_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_out_cutout_valid && !out_dma_cutout_ready && !ctrl_all_clear |=>
      dma_out_cutout_valid && $stable(
      dma_out_cutout
  ));

  a_resync_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_out_resync_valid && !out_ing_resync_ready && !ctrl_all_clear |=>
      ing_out_resync_valid && $stable(
      ing_out_resync
  ));

  a_candidate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_out_candidate_valid && !out_cq_candidate_ready && !ctrl_all_clear |=>
      cq_out_candidate_valid && $stable(
      cq_out_candidate
  ));

  // Cover back-pressure inside a record
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready && (word_q != '0));

endmodule
