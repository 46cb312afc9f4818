// Output record framing

module mfrb_out
  import mfrb_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ctrl_all_halt,
    input  logic                            ctrl_all_clear,
    input  logic                            cq_out_trigger_valid,
    input  rec_trigger_t                    cq_out_trigger,
    output logic                            out_cq_trigger_ready,
    input  logic                            dma_out_cutout_valid,
    input  rec_cutout_t                     dma_out_cutout,
    output logic                            out_dma_cutout_ready,
    input  logic                            ing_out_resync_valid,
    input  rec_resync_t                     ing_out_resync,
    output logic                            out_ing_resync_ready,
    input  logic                            cq_out_candidate_valid,
    input  rec_candidate_t                  cq_out_candidate,
    output logic                            out_cq_candidate_ready,
    output logic           [OUT_DATA_W-1:0] m_axis_tdata,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic                            m_axis_tlast,
    output logic                            out_ctrl_idle
);

  localparam int unsigned RECORD_W = $bits(rec_candidate_t);
  localparam int unsigned WORDS_W = 3;
  localparam logic [WORDS_W-1:0] CANDIDATE_WORDS = WORDS_W'($bits(rec_candidate_t) / OUT_DATA_W);
  localparam logic [WORDS_W-1:0] TRIGGER_WORDS = WORDS_W'($bits(rec_trigger_t) / OUT_DATA_W);
  localparam logic [WORDS_W-1:0] CUTOUT_WORDS = WORDS_W'($bits(rec_cutout_t) / OUT_DATA_W);
  localparam logic [WORDS_W-1:0] RESYNC_WORDS = WORDS_W'($bits(rec_resync_t) / OUT_DATA_W);
  localparam logic [WORDS_W-1:0] LAST_WORD = WORDS_W'(1);
  localparam int unsigned FLAG_BITS = 3;

  logic                          start;
  logic                          grant;
  logic                          take_trigger;
  logic                          take_cutout;
  logic                          take_resync;
  logic                          take_candidate;
  logic                          word_taken;
  rec_trigger_t                  trigger;
  rec_cutout_t                   cutout;
  rec_resync_t                   resync;
  rec_candidate_t                candidate;
  logic           [RECORD_W-1:0] record_next;
  logic           [ WORDS_W-1:0] words_next;
  logic                          clear_unused;

  logic                          busy_q;
  logic           [RECORD_W-1:0] record_q;
  logic           [ WORDS_W-1:0] words_q;

  // A record shown on the stream must complete, so a search clear leaves it
  assign clear_unused = ctrl_all_clear;

  // Grant the highest-priority record at a record boundary
  assign start = !busy_q && !ctrl_all_halt;
  assign take_trigger = start && cq_out_trigger_valid;
  assign take_cutout = start && !cq_out_trigger_valid && dma_out_cutout_valid;
  assign take_resync = start && !cq_out_trigger_valid && !dma_out_cutout_valid &&
                       ing_out_resync_valid;
  assign take_candidate = start && !cq_out_trigger_valid && !dma_out_cutout_valid &&
                          !ing_out_resync_valid && cq_out_candidate_valid;

  assign grant = take_trigger || take_cutout || take_resync || take_candidate;

  assign out_cq_trigger_ready = take_trigger;
  assign out_dma_cutout_ready = take_cutout;
  assign out_ing_resync_ready = take_resync;
  assign out_cq_candidate_ready = take_candidate;

  // Force the kind and clear the unused fields
  always_comb begin
    trigger = cq_out_trigger;
    trigger.head.kind = REC_TRIGGER;
    trigger.reserved = '0;
    trigger.flags[7:FLAG_BITS] = '0;

    cutout = dma_out_cutout;
    cutout.head.kind = REC_CUTOUT;
    cutout.reserved = '0;

    resync = ing_out_resync;
    resync.head.kind = REC_RESYNC;
    resync.reserved = '0;

    candidate = cq_out_candidate;
    candidate.head.kind = REC_CANDIDATE;
    candidate.reserved2 = '0;
    candidate.reserved3 = '0;
    candidate.flags[7:FLAG_BITS] = '0;
    candidate.passes[7:NUM_PASSES] = '0;
  end

  // Load the granted record, word 0 in the low bits
  always_comb begin
    record_next = RECORD_W'(candidate);
    words_next  = CANDIDATE_WORDS;
    if (take_trigger) begin
      record_next = RECORD_W'(trigger);
      words_next  = TRIGGER_WORDS;
    end else if (take_cutout) begin
      record_next = RECORD_W'(cutout);
      words_next  = CUTOUT_WORDS;
    end else if (take_resync) begin
      record_next = RECORD_W'(resync);
      words_next  = RESYNC_WORDS;
    end
  end

  // Send one word a handshake
  assign word_taken = busy_q && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      words_q <= '0;
    end else if (grant || word_taken) begin
      if (word_taken) begin
        busy_q  <= words_q != LAST_WORD;
        words_q <= words_q - 1'b1;
      end else begin
        busy_q  <= 1'b1;
        words_q <= words_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      record_q <= record_next;
    end else if (word_taken) begin
      record_q <= record_q >> OUT_DATA_W;
    end
  end

  assign m_axis_tvalid = busy_q;
  assign m_axis_tdata  = record_q[OUT_DATA_W-1:0];
  assign m_axis_tlast  = busy_q && (words_q == LAST_WORD);
  assign out_ctrl_idle = !busy_q;

endmodule
