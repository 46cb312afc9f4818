// Cluster unit checker

module mfrb_cluster_chk
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input logic                                                    clk,
  input logic                                                    rst_n,
  input logic                                                    ctrl_all_clear,
  input logic                                                    trl_clu_valid,
  input det_t                                                    trl_clu_det,
  input logic                                                    clu_trl_ready,
  input logic                                                    clu_cq_cand_valid,
  input rec_candidate_t                                          clu_cq_cand,
  input logic                                                    cq_clu_cand_ready,
  input logic                                                    clu_cq_trig_valid,
  input cut_req_t                                                clu_cq_trig,
  input logic                                                    cq_clu_trig_ready,
  input clu_blk_t                                                clu_cq_cand_blk,
  input clu_blk_t                                                clu_cq_trig_blk,
  input logic                                                    clu_cq_beam_clear,
  input logic           [         BEAM_W-1:0]                    clu_cq_clear_beam,
  input logic                                                    clu_ctrl_evict,
  input logic                                                    clu_ctrl_late_drop,
  input logic                                                    clu_ctrl_idle,
  input clu_op_e                                                 op,
  input logic           [CLUSTER_ENTRIES-1:0]                    op_target,
  input logic           [CLUSTER_ENTRIES-1:0]                    op_source,
  input logic           [CLUSTER_ENTRIES-1:0]                    op_place,
  input clu_entry_t     [CLUSTER_ENTRIES-1:0]                    table_entry,
  input logic           [CLUSTER_ENTRIES-1:0]                    table_valid,
  input logic                                                    s1_load,
  input logic                                                    s2_move,
  input logic                                                    seq_idle,
  input logic                                                    s3_done,
  input clu_fwd_t                                                fwd,
  input logic                                                    s3_valid_q,
  input clu_item_t                                               s3_item_q,
  input clu_rel_t       [CLUSTER_ENTRIES-1:0]                    s3_rel,
  input logic           [CLUSTER_ENTRIES-1:0]                    s3_friend,
  input logic           [CLUSTER_ENTRIES-1:0]                    s3_place,
  input logic                                                    s3_merge,
  input logic                                                    s3_full,
  input logic                                                    s3_late,
  input logic                                                    fdmt_clu_issue,
  input logic           [         BEAM_W-1:0]                    fdmt_clu_issue_beam,
  input logic                                                    s1_started,
  input clu_item_t                                               s1_item_q,
  input logic           [      NUM_BEAMS-1:0]                    beam_moved,
  input logic           [      NUM_BEAMS-1:0]                    beam_behind,
  input logic           [      NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] beam_epoch_count,
  input logic           [      NUM_BEAMS-1:0][BEAM_BLOCKS_W-1:0] beam_waiting,
  input logic           [      NUM_BEAMS-1:0][BEAM_BLOCKS_W-1:0] beam_older
);

  localparam int unsigned COUNT_W = 32;

  logic                                  take;
  logic                                  take_det;
  logic                                  placed;
  logic                                  joined;
  logic [CLUSTER_ENTRIES-1:0]            free;
  logic                                  same_block;
  logic                                  deciding;
  logic [CLUSTER_ENTRIES-1:0]            fresh_friend;
  logic [CLUSTER_ENTRIES-1:0]            fresh_place;
  logic [CLUSTER_ENTRIES-1:0]            rel_match;
  logic                                  fresh_late;
  logic [         BEAM_W-1:0]            item_beam;
  logic                                  floor_valid;
  logic [          SEQ_W-1:0]            floor_seq;

  logic                                  in_block_q;
  det_t                                  block_q;
  logic [        COUNT_W-1:0]            dets_in_q;
  logic [        COUNT_W-1:0]            dets_done_q;
  logic [      NUM_BEAMS-1:0]            released_q;
  logic [      NUM_BEAMS-1:0][SEQ_W-1:0] released_peak_q;

  assign take = trl_clu_valid && clu_trl_ready;
  assign take_det = take && !trl_clu_det.block_end;
  assign placed = op_place != '0;
  assign joined = (op_place & table_valid) != '0;
  assign free = ~table_valid;

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !clu_trl_ready && !clu_cq_cand_valid && !clu_cq_trig_valid && !clu_cq_beam_clear);

  // Input held under back-pressure
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trl_clu_valid && !clu_trl_ready |=> trl_clu_valid && $stable(
      trl_clu_det
  ));

  // Known control outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        clu_trl_ready,
        clu_cq_cand_valid,
        clu_cq_trig_valid,
        clu_cq_beam_clear,
        clu_ctrl_evict,
        clu_ctrl_late_drop,
        clu_ctrl_idle
      }
  ));

  // The queue side never holds a record back
  a_cand_taken :
  assert property (@(posedge clk) disable iff (!rst_n) clu_cq_cand_valid |-> cq_clu_cand_ready);

  a_trig_taken :
  assert property (@(posedge clk) disable iff (!rst_n) clu_cq_trig_valid |-> cq_clu_trig_ready);

  // One record or restart a cycle, in the order of raising and release
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {clu_cq_cand_valid, clu_cq_trig_valid, clu_cq_beam_clear}
  ));

  a_evict_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    clu_ctrl_evict |-> clu_cq_cand_valid && clu_cq_cand.flags[0]);

  a_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    clu_cq_cand_valid |-> clu_cq_cand.head.kind == REC_CANDIDATE);

  // Every item of a block carries the block's key, flag and settings
  assign same_block = (trl_clu_det.beam == block_q.beam) && (trl_clu_det.pass == block_q.pass) &&
      (trl_clu_det.block_end_seq == block_q.block_end_seq) &&
      (trl_clu_det.first == block_q.first) && (trl_clu_det.cfg == block_q.cfg);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      in_block_q <= 1'b0;
    end else if (take) begin
      in_block_q <= !trl_clu_det.block_end;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !in_block_q) begin
      block_q <= trl_clu_det;
    end
  end

  a_block_fields :
  assert property (@(posedge clk) disable iff (!rst_n) take && in_block_q |-> same_block);

  // Candidates of a beam leave in peak time order
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic cand_here;
    logic restart_here;

    assign cand_here = clu_cq_cand_valid && (clu_cq_cand.head.beam == 8'(beam));
    assign restart_here = clu_cq_beam_clear && (clu_cq_clear_beam == BEAM_W'(beam));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        released_q[beam] <= 1'b0;
      end else if (ctrl_all_clear || restart_here || cand_here) begin
        released_q[beam] <= cand_here && !ctrl_all_clear;
      end
    end

    always_ff @(posedge clk) begin
      if (cand_here) begin
        released_peak_q[beam] <= clu_cq_cand.head.seq;
      end
    end

    a_peak_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand_here && released_q[beam] |->
      !seq_before(
        clu_cq_cand.head.seq, released_peak_q[beam]
    ));
  end

  // Blocks still to start stay within the bound of the beam, so neither count
  // wraps, and a block judged of the present epoch carries the beam's count
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_blocks
    logic start_here;

    assign start_here = s1_started && (s1_item_q.det.beam == BEAM_W'(beam));

    a_waiting_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beam_waiting[beam] <= BEAM_BLOCKS_W'(BEAM_BLOCKS_MAX)) &&
      (beam_older[beam] <= beam_waiting[beam]));

    a_start_issued :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      start_here |-> beam_waiting[beam] != '0);

    a_older_step :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      !beam_moved[beam] |=> beam_older[beam] <= $past(
        beam_older[beam]
    ));

    a_present_count :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      start_here && !beam_behind[beam] |->
      s1_item_q.det.epoch_count == beam_epoch_count[beam])
    else
      $error(
          "beam %0d: block of the present epoch carries count %0d, the beam is at %0d",
          beam,
          s1_item_q.det.epoch_count,
          beam_epoch_count[beam]
      );

    c_start_older :
    cover property (@(posedge clk) disable iff (!rst_n) start_here && (beam_older[beam] != '0));
  end

  // A cluster raises its trigger once
  a_trigger_once :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_TRIGGERED |-> $onehot(
      op_target
  ) && ((op_target & table_valid) == op_target) && !table_entry[$clog2(
      op_target
  )].triggered && table_entry[$clog2(
      op_target
  )].peak_trig);

  // Table operations stay within the entries in use
  a_place_alone :
  assert property (@(posedge clk) disable iff (!rst_n) placed |-> $onehot(
      op_place
  ) && (op == OP_NONE));

  a_new_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    placed && !joined |-> op_place == (free & (~free + 1'b1)));

  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n) joined |-> !table_entry[$clog2(
      op_place
  )].closed);

  a_fold_pair :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_FOLD |-> $onehot(
      op_target
  ) && $onehot(
      op_source
  ) && (op_target != op_source) && ((op_target & table_valid) == op_target) &&
      ((op_source & table_valid) == op_source));

  a_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_FREE |-> $onehot(
      op_source
  ) && ((op_source & table_valid) == op_source));

  a_free_closed :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_FREE |=> clu_cq_cand_valid);

  // Every detection joins, starts a cluster or is dropped and counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dets_in_q <= '0;
    end else if (ctrl_all_clear) begin
      dets_in_q <= '0;
    end else if (take_det) begin
      dets_in_q <= dets_in_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dets_done_q <= '0;
    end else if (ctrl_all_clear) begin
      dets_done_q <= '0;
    end else if (placed || clu_ctrl_late_drop) begin
      dets_done_q <= dets_done_q + COUNT_W'(placed) + COUNT_W'(clu_ctrl_late_drop);
    end
  end

  a_det_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) dets_done_q <= dets_in_q);

  a_det_accounted :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    clu_ctrl_idle |-> dets_done_q == dets_in_q);

  // No fold or eviction start meets a load of the compare stage, which
  // forwards a placement only
  a_load_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_load |-> (op != OP_FOLD) && (!placed || seq_idle));

  a_move_behind :
  assert property (@(posedge clk) disable iff (!rst_n) s2_move |-> !s3_valid_q || s3_done);

  // The friend search leaves folds out, so no detection moves on with one
  a_move_no_fold :
  assert property (@(posedge clk) disable iff (!rst_n) s2_move |-> op != OP_FOLD);

  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fwd.place == op_place) && ((fwd.start & ~op_place) == '0));

  // The registered decision equals a fresh search of the table
  assign deciding   = seq_idle && s3_valid_q && !s3_item_q.det.block_end;
  assign fresh_late = floor_valid && seq_before(s3_item_q.det.time_seq, floor_seq);

  // Take the floor of the detection's beam from the released candidates and
  // restarts on the ports, never from the unit's own floor. A record on the
  // port in this cycle counts already, because the unit sets its floor as
  // the record leaves.
  always_comb begin
    item_beam   = s3_item_q.det.beam;
    floor_valid = released_q[item_beam];
    floor_seq   = released_peak_q[item_beam];
    if (clu_cq_beam_clear && (clu_cq_clear_beam == item_beam)) begin
      floor_valid = 1'b0;
    end
    if (clu_cq_cand_valid && (clu_cq_cand.head.beam == 8'(item_beam))) begin
      floor_valid = 1'b1;
      floor_seq   = clu_cq_cand.head.seq;
    end
  end

  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_fresh
    clu_entry_t entry;
    clu_item_t  item;

    assign entry = table_entry[index];
    assign item = s3_item_q;

    assign fresh_friend[index] = table_valid[index] && !entry.closed && !seq_before(
        item.t_plus, entry.first
    ) && !seq_before(
        entry.last, item.t_minus
    ) && (item.dm_plus >= DM_LINK_W'(entry.dm_min)) && (item.dm_minus <= $signed(
        DM_LOW_W'(entry.dm_max)
    )) && (item.x_plus >= X_LINK_W'(entry.x_min)) && (item.x_minus <= $signed(
        X_LOW_W'(entry.x_max)
    ));

    assign rel_match[index] = !table_valid[index] || ((s3_rel[index].lt_first == seq_before(
        item.det.time_seq, entry.first
    )) && (s3_rel[index].gt_last == seq_before(
        entry.last, item.det.time_seq
    )) && (s3_rel[index].lt_peak == seq_before(
        item.det.time_seq, entry.peak_time
    )) && (s3_rel[index].eq_peak == (item.det.time_seq == entry.peak_time)));
  end

  assign fresh_place = (fresh_friend != '0) ? (fresh_friend & (~fresh_friend + 1'b1)) :
      (free & (~free + 1'b1));

  a_fresh_late :
  assert property (@(posedge clk) disable iff (!rst_n) deciding |-> s3_late == fresh_late);

  a_fresh_friend :
  assert property (@(posedge clk) disable iff (!rst_n)
    deciding && !fresh_late |-> (s3_friend == fresh_friend) && (s3_place == fresh_place) &&
    (s3_merge == ((fresh_friend & ~fresh_place) != '0)) && (s3_full == (fresh_place == '0)));

  a_decide_place :
  assert property (@(posedge clk) disable iff (!rst_n) deciding && !fresh_late |-> op_place == s3_place);

  a_fresh_rel :
  assert property (@(posedge clk) disable iff (!rst_n) deciding && !fresh_late |-> rel_match == '1);

  // Outcomes only for detections in the decide stage
  a_outcome_has_det :
  assert property (@(posedge clk) disable iff (!rst_n)
    placed |-> s3_valid_q && !s3_item_q.det.block_end);

  // Cover the rare paths
  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) clu_ctrl_evict);

  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) clu_ctrl_late_drop);

  c_fold :
  cover property (@(posedge clk) disable iff (!rst_n) op == OP_FOLD);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) clu_cq_beam_clear);

  c_window :
  cover property (@(posedge clk) disable iff (!rst_n) clu_cq_cand_valid && clu_cq_cand.flags[2]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) placed ##1 placed);

endmodule
