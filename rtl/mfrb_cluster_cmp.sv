// Cluster compares and friend search

module mfrb_cluster_cmp
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                             clk,
  input  clu_item_t                        s1_item,
  input  logic                             s1_load,
  input  clu_item_t                        s2_item,
  input  logic                             s2_move,
  input  clu_item_t                        s3_item,
  input  clu_entry_t [CLUSTER_ENTRIES-1:0] table_entry,
  input  logic       [CLUSTER_ENTRIES-1:0] table_valid,
  input  clu_fwd_t                         fwd,
  input  logic                             floor_valid,
  input  logic       [          SEQ_W-1:0] floor_seq,
  output clu_rel_t   [CLUSTER_ENTRIES-1:0] s3_rel,
  output logic       [CLUSTER_ENTRIES-1:0] s3_friend,
  output logic       [CLUSTER_ENTRIES-1:0] s3_place,
  output logic                             s3_merge,
  output logic                             s3_full,
  output logic                             s3_late
);

  clu_rel_t [CLUSTER_ENTRIES-1:0] s1_rel;
  clu_rel_t                       s1_point_now;
  clu_rel_t                       s1_point_next;
  clu_rel_t [CLUSTER_ENTRIES-1:0] s1_rel_fwd;
  clu_rel_t                       s2_source_rel;
  clu_rel_t [CLUSTER_ENTRIES-1:0] s2_rel_fwd;
  clu_rel_t [CLUSTER_ENTRIES-1:0] s2_rel_move;
  logic                           dm_low_point;
  logic                           dm_high_point;
  logic                           x_low_point;
  logic                           x_high_point;
  logic                           start_friend;
  logic     [CLUSTER_ENTRIES-1:0] s2_friend;
  logic                           s2_any_friend;
  logic     [CLUSTER_ENTRIES-1:0] s2_free;
  logic     [CLUSTER_ENTRIES-1:0] s2_place;
  logic     [CLUSTER_ENTRIES-1:0] friend_low;
  logic     [CLUSTER_ENTRIES-1:0] free_low;
  logic                           s2_late;
  logic                           item_unused;

  clu_rel_t [CLUSTER_ENTRIES-1:0] s2_rel_q;
  clu_rel_t                       s2_point_q;
  clu_rel_t [CLUSTER_ENTRIES-1:0] s3_rel_q;
  logic     [CLUSTER_ENTRIES-1:0] s3_friend_q;
  logic     [CLUSTER_ENTRIES-1:0] s3_place_q;
  logic                           s3_merge_q;
  logic                           s3_full_q;
  logic                           s3_late_q;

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

  // Apply the table write of this cycle to the relations of one entry.
  // A join widens the box to the placed detection, so each bound test is
  // the OR (outer bounds) or AND (strict order) of the old test and the
  // test against the detection alone. A fold takes the source's fields.
  function automatic clu_rel_t forward(clu_rel_t rel, clu_rel_t point, clu_rel_t source,
                                       logic place, logic start, logic peak, logic fold,
                                       logic fold_first, logic fold_last, logic fold_peak);
    clu_rel_t next;
    next = rel;
    if (place && start) begin
      next = point;
    end else if (place) begin
      next.t_low = rel.t_low || point.t_low;
      next.t_high = rel.t_high || point.t_high;
      next.lt_first = rel.lt_first && point.lt_first;
      next.gt_last = rel.gt_last && point.gt_last;
      if (peak) begin
        next.lt_peak = point.lt_peak;
        next.eq_peak = point.eq_peak;
      end
    end
    if (fold && fold_first) begin
      next.t_low = source.t_low;
      next.lt_first = source.lt_first;
    end
    if (fold && fold_last) begin
      next.t_high  = source.t_high;
      next.gt_last = source.gt_last;
    end
    if (fold && fold_peak) begin
      next.lt_peak = source.lt_peak;
      next.eq_peak = source.eq_peak;
    end
    return next;
  endfunction

  // Only some fields of the items are compared here
  assign item_unused = (^s1_item) ^ (^s2_item) ^ (^s3_item);

  // Compare the next detection with every entry in parallel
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

  // Compare with the detection placed now and the one it follows
  assign s1_point_now = relate(
      s1_item.det.time_seq,
      s1_item.t_plus,
      s1_item.t_minus,
      s3_item.det.time_seq,
      s3_item.det.time_seq,
      s3_item.det.time_seq
  );

  assign s1_point_next = relate(
      s1_item.det.time_seq,
      s1_item.t_plus,
      s1_item.t_minus,
      s2_item.det.time_seq,
      s2_item.det.time_seq,
      s2_item.det.time_seq
  );

  // Forward the placement of this cycle. No fold or eviction runs in a
  // cycle that loads the compare stage, so only a placement is applied.
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_load_fwd
    assign s1_rel_fwd[index] = forward(
        s1_rel[index],
        s1_point_now,
        s1_point_now,
        fwd.place[index],
        fwd.start[index],
        fwd.peak[index],
        1'b0,
        1'b0,
        1'b0,
        1'b0
    );
  end

  // Keep the relations of the waiting detection current. The detection
  // never moves on in a cycle with a fold, so the relations it takes to the
  // decide stage apply only the placement.
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_move_fwd
    assign s2_rel_move[index] = forward(
        s2_rel_q[index],
        s2_point_q,
        s2_point_q,
        fwd.place[index],
        fwd.start[index],
        fwd.peak[index],
        1'b0,
        1'b0,
        1'b0,
        1'b0
    );
  end

  always_comb begin
    s2_source_rel = '0;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (fwd.fold_source[index]) begin
        s2_source_rel = s2_source_rel | s2_rel_q[index];
      end
    end
  end

  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_wait_fwd
    assign s2_rel_fwd[index] = forward(
        s2_rel_q[index],
        s2_point_q,
        s2_source_rel,
        fwd.place[index],
        fwd.start[index],
        fwd.peak[index],
        fwd.fold_target[index],
        fwd.fold_first,
        fwd.fold_last,
        fwd.fold_peak
    );
  end

  // Write every cycle, so that no enable sits behind the stall logic
  always_ff @(posedge clk) begin
    s2_rel_q <= s1_load ? s1_rel_fwd : s2_rel_fwd;
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s2_point_q <= s1_point_next;
    end
  end

  // Test DM and width against the placed detection
  assign dm_low_point  = s2_item.dm_plus >= DM_LINK_W'(s3_item.det.dm);
  assign dm_high_point = s2_item.dm_minus <= $signed(DM_LOW_W'(s3_item.det.dm));
  assign x_low_point   = s2_item.x_plus >= X_LINK_W'(s3_item.x);
  assign x_high_point  = s2_item.x_minus <= $signed(X_LOW_W'(s3_item.x));

  assign start_friend = s2_point_q.t_low && s2_point_q.t_high && dm_low_point && dm_high_point &&
      x_low_point && x_high_point;

  // Find the friends in the table after this cycle's write. Each entry is
  // tested as it stands and as joined by the placed detection, so that the
  // placement, which settles late, only selects the answer.
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_friend
    clu_entry_t entry;
    logic       entry_unused;
    logic       t_low;
    logic       t_high;
    logic       open;
    logic       dm_low;
    logic       dm_high;
    logic       x_low;
    logic       x_high;
    logic       keep_friend;
    logic       join_friend;

    assign entry = table_entry[index];
    assign t_low = s2_rel_q[index].t_low;
    assign t_high = s2_rel_q[index].t_high;
    assign entry_unused = ^entry;

    assign open    = table_valid[index] && !entry.closed;
    assign dm_low  = s2_item.dm_plus >= DM_LINK_W'(entry.dm_min);
    assign dm_high = s2_item.dm_minus <= $signed(DM_LOW_W'(entry.dm_max));
    assign x_low   = s2_item.x_plus >= X_LINK_W'(entry.x_min);
    assign x_high  = s2_item.x_minus <= $signed(X_LOW_W'(entry.x_max));

    assign keep_friend = open && t_low && t_high && dm_low && dm_high && x_low && x_high;
    assign join_friend = open && (t_low || s2_point_q.t_low) && (t_high || s2_point_q.t_high) &&
        (dm_low || dm_low_point) && (dm_high || dm_high_point) && (x_low || x_low_point) &&
        (x_high || x_high_point);

    always_comb begin
      if (!fwd.place[index]) begin
        s2_friend[index] = keep_friend;
      end else if (table_valid[index]) begin
        s2_friend[index] = join_friend;
      end else begin
        s2_friend[index] = start_friend;
      end
    end
  end

  // Join the lowest friend, or start in the lowest free entry. Each lowest
  // bit tests the bits below it directly, which is shallower than a carry.
  assign s2_free = ~(table_valid | fwd.place);

  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_lowest
    localparam logic [CLUSTER_ENTRIES-1:0] BELOW = (CLUSTER_ENTRIES'(1) << index) - 1'b1;

    assign friend_low[index] = s2_friend[index] && ((s2_friend & BELOW) == '0);
    assign free_low[index]   = s2_free[index] && ((s2_free & BELOW) == '0);
  end

  assign s2_any_friend = s2_friend != '0;
  assign s2_place = s2_any_friend ? friend_low : free_low;

  // Test against the floor, which only a sequence moves
  assign s2_late  = floor_valid && seq_before(s2_item.det.time_seq, floor_seq);

  // Register the decision inputs
  always_ff @(posedge clk) begin
    if (s2_move) begin
      s3_rel_q <= s2_rel_move;
      s3_friend_q <= s2_friend;
      s3_place_q <= s2_place;
      s3_merge_q <= (s2_friend & ~friend_low) != '0;
      s3_full_q <= !s2_any_friend && (s2_free == '0);
      s3_late_q <= s2_late;
    end
  end

  assign s3_rel = s3_rel_q;
  assign s3_friend = s3_friend_q;
  assign s3_place = s3_place_q;
  assign s3_merge = s3_merge_q;
  assign s3_full = s3_full_q;
  assign s3_late = s3_late_q;

endmodule
