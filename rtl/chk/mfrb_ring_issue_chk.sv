// Ring issue checker

module mfrb_ring_issue_chk
  import mfrb_pkg::*;
(
  input logic                                            clk,
  input logic                                            rst_n,
  input logic [NUM_PASSES-1:0][NUM_BEAMS-1:0][SEQ_W-1:0] trk_iss_valid_from,
  input logic                                            iss_trk_raise,
  input logic                                            b_load,
  input logic                                            a_valid_q,
  input logic                                            a_first_q,
  input logic [    PASS_W-1:0]                           a_pass_q,
  input logic [    BEAM_W-1:0]                           a_beam_q,
  input logic [     SEQ_W-1:0]                           a_seq_q,
  input logic [     SEQ_W-1:0]                           a_cand_q
);

  logic [SEQ_W-1:0] cand;
  logic [SEQ_W-1:0] cand_ahead;
  logic             raise;

  // Work out the candidate of the beat in stage A from its sample
  always_comb begin
    if (a_pass_q == PASS_W'(0)) begin
      cand = a_seq_q + SEQ_W'(1) - SEQ_W'(HIST_DEPTH);
    end else begin
      cand = pass_wrap(a_seq_q + SEQ_W'(1) - SEQ_W'(DEC_DEPTH), a_pass_q);
    end
  end

  a_cand :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_q |-> a_cand_q == cand);

  // The raise decided as the sample started matches a compare with the
  // valid_from that stands as its first beat goes to stage B
  assign cand_ahead = pass_diff(a_cand_q, trk_iss_valid_from[a_pass_q][a_beam_q], a_pass_q);
  assign raise = b_load && a_first_q && !cand_ahead[SEQ_W-1] && (cand_ahead != '0);

  a_raise_now :
  assert property (@(posedge clk) disable iff (!rst_n) iss_trk_raise == raise);

endmodule
