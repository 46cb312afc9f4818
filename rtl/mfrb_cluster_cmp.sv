// Cluster time compares

module mfrb_cluster_cmp
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                             clk,
  input  clu_item_t                        s1_item,
  input  clu_entry_t [CLUSTER_ENTRIES-1:0] table_entry,
  input  logic                             floor_valid,
  input  logic       [          SEQ_W-1:0] floor_seq,
  input  logic       [          SEQ_W-1:0] s2_time,
  input  logic                             s1_load,
  input  clu_fwd_t                         s1_fwd,
  output clu_rel_t   [CLUSTER_ENTRIES-1:0] s2_rel,
  output logic                             s2_late
);

  clu_rel_t [CLUSTER_ENTRIES-1:0] s1_rel;
  clu_rel_t                       s1_prev_rel;
  clu_rel_t [CLUSTER_ENTRIES-1:0] s1_rel_fwd;
  logic                           s1_late;
  logic                           item_unused;

  clu_rel_t [CLUSTER_ENTRIES-1:0] s2_rel_q;
  logic                           s2_late_q;

  // Relate a time point to the detection
  function automatic clu_rel_t relate(logic [SEQ_W-1:0] time_seq, logic [SEQ_W-1:0] t_plus,
                                      logic [SEQ_W-1:0] t_minus, logic [SEQ_W-1:0] first,
                                      logic [SEQ_W-1:0] last, logic [SEQ_W-1:0] peak);
    clu_rel_t rel;
    rel.t_low = !seq_before(t_plus, first);
    rel.t_high = !seq_before(last, t_minus);
    rel.lt_first = seq_before(time_seq, first);
    rel.gt_last = seq_before(last, time_seq);
    rel.lt_peak = seq_before(time_seq, peak);
    rel.eq_peak = time_seq == peak;
    return rel;
  endfunction

  // Only the time fields are compared here
  assign item_unused = ^s1_item;

  // Compare with every entry in parallel
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_entry
    assign s1_rel[index] = relate(
        s1_item.det.time_seq,
        s1_item.t_plus,
        s1_item.t_minus,
        table_entry[index].first,
        table_entry[index].last,
        table_entry[index].peak_time
    );
  end

  // Compare with the detection being decided in this cycle
  assign s1_prev_rel = relate(
      s1_item.det.time_seq, s1_item.t_plus, s1_item.t_minus, s2_time, s2_time, s2_time
  );

  assign s1_late = floor_valid && seq_before(s1_item.det.time_seq, floor_seq);

  // Replace the relations of fields that the decided detection rewrites.
  // Forward here rather than after the register, which keeps the mux out of
  // the friend search of the next cycle.
  always_comb begin
    s1_rel_fwd = s1_rel;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (s1_fwd.valid && s1_fwd.target[index]) begin
        if (s1_fwd.first_new) begin
          s1_rel_fwd[index].t_low = s1_prev_rel.t_low;
          s1_rel_fwd[index].lt_first = s1_prev_rel.lt_first;
        end
        if (s1_fwd.last_new) begin
          s1_rel_fwd[index].t_high  = s1_prev_rel.t_high;
          s1_rel_fwd[index].gt_last = s1_prev_rel.gt_last;
        end
        if (s1_fwd.peak_new) begin
          s1_rel_fwd[index].lt_peak = s1_prev_rel.lt_peak;
          s1_rel_fwd[index].eq_peak = s1_prev_rel.eq_peak;
        end
      end
    end
  end

  // Register the relations
  always_ff @(posedge clk) begin
    if (s1_load) begin
      s2_rel_q  <= s1_rel_fwd;
      s2_late_q <= s1_late;
    end
  end

  assign s2_rel  = s2_rel_q;
  assign s2_late = s2_late_q;

endmodule
