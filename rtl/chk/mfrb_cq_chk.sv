// Candidate queue checker

module mfrb_cq_chk
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
  input logic           ctrl_all_halt,
  input logic           ctrl_all_clear,
  input logic           clu_cq_cand_valid,
  input rec_candidate_t clu_cq_cand,
  input logic           cq_clu_cand_ready,
  input logic           clu_cq_trig_valid,
  input logic           cq_clu_trig_ready,
  input logic           cq_dma_adm_valid,
  input logic           dma_cq_adm_valid,
  input logic           cq_out_candidate_valid,
  input rec_candidate_t cq_out_candidate,
  input logic           out_cq_candidate_ready,
  input logic           cq_out_trigger_valid,
  input rec_trigger_t   cq_out_trigger,
  input logic           out_cq_trigger_ready,
  input logic           cq_ctrl_cand_drop_rate,
  input logic           cq_ctrl_cand_drop_full,
  input logic           cq_ctrl_trig_drop_rate,
  input logic           cq_ctrl_trig_drop_full,
  input logic           cq_ctrl_idle,
  input logic           cand_pass,
  input logic           cand_push,
  input logic           trig_pass,
  input logic           trig_push,
  input logic           dma_cq_adm_busy
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LIMITER_DEPTH = 4;
  localparam int unsigned ADMISSION_DEPTH = 8;

  logic               cand_in;
  logic               trig_in;
  logic               cand_taken;
  logic               trig_taken;
  logic [COUNT_W-1:0] cand_in_count;
  logic [COUNT_W-1:0] cand_out_count;
  logic [COUNT_W-1:0] trig_in_count;
  logic [COUNT_W-1:0] trig_decided_count;
  logic [COUNT_W-1:0] trig_adm_count;
  logic [COUNT_W-1:0] trig_offered_count;
  logic [COUNT_W-1:0] trig_done_count;
  logic [COUNT_W-1:0] cand_stamp         [$];
  logic [COUNT_W-1:0] queued_stamp       [$];
  logic [COUNT_W-1:0] front_stamp;
  logic [COUNT_W-1:0] cand_decided_stamp;
  logic               cand_decided_q;
  logic [COUNT_W-1:0] cand_decided_level;
  logic               trig_decided_q;
  logic [COUNT_W-1:0] trig_decided_level;
  logic               cand_settled;
  logic               trig_settled;
  logic [COUNT_W-1:0] cand_level;
  logic [COUNT_W-1:0] trig_level;
  logic [COUNT_W-1:0] trig_path_count;
  logic               trig_waiting;

  assign cand_in = clu_cq_cand_valid && cq_clu_cand_ready;
  assign trig_in = clu_cq_trig_valid && cq_clu_trig_ready;
  assign cand_taken = cq_out_candidate_valid && out_cq_candidate_ready;
  assign trig_taken = cq_out_trigger_valid && out_cq_trigger_ready;

  // Count records in and outcomes out of every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      cand_in_count = '0;
      cand_out_count = '0;
      trig_in_count = '0;
      trig_offered_count = '0;
      trig_decided_count = '0;
      trig_adm_count = '0;
      trig_done_count = '0;
      cand_stamp.delete();
      queued_stamp.delete();
    end else begin
      // Queue a candidate passed in the cycle before unless its drop strobe came
      if (cand_decided_q && !cq_ctrl_cand_drop_full) begin
        queued_stamp.push_back(cand_decided_stamp);
      end

      // Stamp each candidate with the triggers that came in before it
      if (cand_in) begin
        cand_stamp.push_back(trig_in_count + COUNT_W'(trig_in));
        cand_in_count = cand_in_count + 1'b1;
      end
      if (trig_in) begin
        trig_in_count = trig_in_count + 1'b1;
      end
      if (cand_pass || cq_ctrl_cand_drop_rate) begin
        front_stamp = cand_stamp.pop_front();
      end
      if (cand_pass) begin
        cand_decided_stamp = front_stamp;
      end
      cand_out_count = cand_out_count + COUNT_W'(cand_pass) + COUNT_W'(cq_ctrl_cand_drop_rate);
      trig_offered_count = trig_offered_count + COUNT_W'(cq_dma_adm_valid) +
                           COUNT_W'(cq_ctrl_trig_drop_rate);
      trig_decided_count = trig_decided_count + COUNT_W'(dma_cq_adm_valid);
      trig_adm_count = trig_adm_count + COUNT_W'(cq_dma_adm_valid);
      trig_done_count = trig_done_count + COUNT_W'(trig_taken) + COUNT_W'(cq_ctrl_trig_drop_rate) +
                        COUNT_W'(cq_ctrl_trig_drop_full);
      if (cand_taken) begin
        front_stamp = queued_stamp.pop_front();
      end
    end
  end

  // Follow both queues from the decisions and the full-drop strobes
  // A strobe comes a cycle after its decision, so an entry decided in the
  // cycle before is added to the level only once the strobe has been seen.
  assign cand_settled = cand_decided_q && !cq_ctrl_cand_drop_full;
  assign trig_settled = trig_decided_q && !cq_ctrl_trig_drop_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_decided_q <= 1'b0;
      cand_decided_level <= '0;
      trig_decided_q <= 1'b0;
      trig_decided_level <= '0;
      cand_level <= '0;
      trig_level <= '0;
      trig_path_count <= '0;
    end else if (ctrl_all_clear) begin
      cand_decided_q <= 1'b0;
      trig_decided_q <= 1'b0;
      cand_level <= '0;
      trig_level <= '0;
      trig_path_count <= '0;
    end else begin
      cand_decided_q <= cand_pass;
      cand_decided_level <= cand_level + COUNT_W'(cand_settled);
      trig_decided_q <= dma_cq_adm_valid;
      trig_decided_level <= trig_level + COUNT_W'(trig_settled);
      cand_level <= cand_level + COUNT_W'(cand_settled) - COUNT_W'(cand_taken);
      trig_level <= trig_level + COUNT_W'(trig_settled) - COUNT_W'(trig_taken);
      trig_path_count <= trig_path_count + COUNT_W'(trig_in) - COUNT_W'(trig_taken) -
                         COUNT_W'(cq_ctrl_trig_drop_rate) - COUNT_W'(cq_ctrl_trig_drop_full);
    end
  end

  // Triggers between the cluster port and the output, less those that leave
  // in this cycle by a rate drop or by the strobe of a full drop
  assign trig_waiting = (trig_path_count - COUNT_W'(cq_ctrl_trig_drop_rate) -
                         COUNT_W'(cq_ctrl_trig_drop_full)) != '0;

  // Readies stay high once reset is over
  a_cand_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cq_clu_cand_ready
  ) |-> cq_clu_cand_ready);

  a_trig_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cq_clu_trig_ready
  ) |-> cq_clu_trig_ready);

  // A record either passes or is dropped by its limiter, never both
  a_cand_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(cand_pass && cq_ctrl_cand_drop_rate));

  a_trig_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(trig_pass && cq_ctrl_trig_drop_rate));

  // A passed record is queued or counted as a full drop, never both
  a_cand_full_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_pass |=> cq_ctrl_cand_drop_full == !$past(
      cand_push
  ));

  a_trig_full_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cq_adm_valid |=> cq_ctrl_trig_drop_full == !$past(
      trig_push
  ));

  // A full drop finds its queue full, and no queue holds more than its depth
  a_cand_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    cq_ctrl_cand_drop_full |-> cand_decided_q && (cand_decided_level == COUNT_W'(CAND_DEPTH)));

  a_trig_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    cq_ctrl_trig_drop_full |-> trig_decided_q && (trig_decided_level == COUNT_W'(TRIG_DEPTH)));

  a_cand_level :
  assert property (@(posedge clk) disable iff (!rst_n) cand_level <= COUNT_W'(CAND_DEPTH));

  a_trig_level :
  assert property (@(posedge clk) disable iff (!rst_n) trig_level <= COUNT_W'(TRIG_DEPTH));

  a_cand_push_passed :
  assert property (@(posedge clk) disable iff (!rst_n) cand_push |-> cand_pass);

  a_trig_push_decided :
  assert property (@(posedge clk) disable iff (!rst_n) trig_push |-> dma_cq_adm_valid);

  // Nothing is lost or made up between the stages
  a_cand_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_in_count - cand_out_count) <= COUNT_W'(LIMITER_DEPTH));

  a_trig_limiter_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trig_in_count - trig_offered_count) <= COUNT_W'(LIMITER_DEPTH));

  a_trig_admission_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trig_adm_count >= trig_decided_count) &&
    ((trig_adm_count - trig_decided_count) <= COUNT_W'(ADMISSION_DEPTH)));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_ctrl_idle && !dma_cq_adm_busy && !clu_cq_cand_valid && !clu_cq_trig_valid |->
      (cand_in_count == cand_out_count) && (trig_in_count == trig_offered_count));

  // Reduce the queue check to a single bit
  // The simulator copies every variable that a property reads on each
  // evaluation, and a copied queue allocates memory. This result is public
  // so that its expression is not folded back into the property.
  logic trig_ahead  /* verilator public_flat_rd */;

  always_comb begin
    trig_ahead = (queued_stamp.size() > 0) &&
      (trig_done_count + COUNT_W'(cq_ctrl_trig_drop_full) >= queued_stamp[0]);
  end

  // A trigger leaves ahead of every candidate that came in after it
  a_trigger_first :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) cand_taken |-> trig_ahead);

  a_trigger_priority :
  assert property (@(posedge clk) disable iff (!rst_n) cand_taken |-> !cq_out_trigger_valid);

  a_new_candidate_waits :
  assert property (@(posedge clk) disable iff (!rst_n) cq_out_candidate_valid && !$past(
      cq_out_candidate_valid
  ) |-> !trig_waiting);

  // Records held until taken
  a_cand_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_out_candidate_valid && !out_cq_candidate_ready && !ctrl_all_clear |=>
      cq_out_candidate_valid && $stable(
      cq_out_candidate
  ));

  a_trig_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_out_trigger_valid && !out_cq_trigger_ready && !ctrl_all_clear |=>
      cq_out_trigger_valid && $stable(
      cq_out_trigger
  ));

  // Kinds on the output
  a_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cq_out_candidate_valid |-> cq_out_candidate.head.kind == REC_CANDIDATE) and
    (cq_out_trigger_valid |-> cq_out_trigger.head.kind == REC_TRIGGER));

  // Cover both drops
  c_cand_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) cq_ctrl_cand_drop_full);

  c_trig_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) cq_ctrl_trig_drop_full);

  c_held_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) cand_push && trig_waiting);

endmodule
