// Cluster unit

module mfrb_cluster
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           ctrl_all_halt,
  input  logic                           ctrl_all_clear,
  input  logic           [NUM_BEAMS-1:0] rw_clu_generation,
  input  logic                           fdmt_clu_issue,
  input  logic           [   BEAM_W-1:0] fdmt_clu_issue_beam,
  input  logic                           trl_clu_valid,
  input  det_t                           trl_clu_det,
  output logic                           clu_trl_ready,
  output logic                           clu_cq_cand_valid,
  output rec_candidate_t                 clu_cq_cand,
  input  logic                           cq_clu_cand_ready,
  output logic                           clu_cq_trig_valid,
  output cut_req_t                       clu_cq_trig,
  input  logic                           cq_clu_trig_ready,
  output clu_blk_t                       clu_cq_cand_blk,
  output clu_blk_t                       clu_cq_trig_blk,
  output logic                           clu_cq_beam_clear,
  output logic           [   BEAM_W-1:0] clu_cq_clear_beam,
  output logic                           clu_ctrl_evict,
  output logic                           clu_ctrl_late_drop,
  output logic                           clu_ctrl_idle
);

  localparam int unsigned DET_W = $bits(det_t);
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned IN_LEVEL_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned ENTRY_W = $clog2(CLUSTER_ENTRIES);
  localparam int unsigned TABLE_DEPTH = NUM_BEAMS * CLUSTER_ENTRIES;
  localparam int unsigned TABLE_ADDR_W = BEAM_W + ENTRY_W;
  localparam int unsigned TABLE_LATENCY = 4;
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(CLUSTER_ENTRIES - 1);

  logic                                                  in_valid;
  det_t                                                  in_det;
  logic                                                  in_take;
  logic       [     IN_LEVEL_W-1:0]                      in_level;
  logic                                                  in_full;
  logic                                                  in_empty;
  clu_item_t                                             in_item;
  logic                                                  s1_load;
  logic                                                  s1_take;
  logic                                                  s2_move;
  logic                                                  s3_free;
  clu_rel_t   [CLUSTER_ENTRIES-1:0]                      s3_rel;
  logic       [CLUSTER_ENTRIES-1:0]                      s3_friend;
  logic       [CLUSTER_ENTRIES-1:0]                      s3_place;
  logic                                                  s3_merge;
  logic                                                  s3_full;
  logic                                                  s3_late;
  logic                                                  s3_done;
  clu_fwd_t                                              fwd;
  logic                                                  s1_started;
  logic                                                  seq_idle;
  clu_op_e                                               op;
  clu_step_t  [ CLUSTER_GROUPS-1:0]                      op_step;
  logic       [CLUSTER_ENTRIES-1:0]                      op_target;
  logic       [CLUSTER_ENTRIES-1:0]                      op_source;
  logic       [CLUSTER_ENTRIES-1:0]                      op_place;
  clu_entry_t                                            op_fold_entry;
  logic                                                  op_fold_first;
  logic                                                  op_fold_last;
  logic                                                  op_fold_peak;
  logic       [CLUSTER_ENTRIES-1:0]                      op_close;
  logic       [CLUSTER_ENTRIES-1:0]                      op_window;
  logic       [CLUSTER_ENTRIES-1:0]                      load_valid;
  logic                                                  load_strobe;
  logic       [CLUSTER_ENTRIES-1:0]                      load_target;
  logic                                                  load_done;
  clu_entry_t [CLUSTER_ENTRIES-1:0]                      table_entry;
  logic       [CLUSTER_ENTRIES-1:0]                      table_valid;
  logic       [CLUSTER_ENTRIES-1:0]                      table_better;
  logic       [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] table_earlier;
  logic                                                  floor_valid;
  logic       [          SEQ_W-1:0]                      floor_seq;
  logic                                                  ram_re;
  logic       [         BEAM_W-1:0]                      ram_raddr;
  logic                                                  ram_we;
  logic       [         BEAM_W-1:0]                      ram_waddr;
  logic                                                  table_re;
  logic       [   TABLE_ADDR_W-1:0]                      table_raddr;
  logic                                                  table_we;
  logic       [   TABLE_ADDR_W-1:0]                      table_waddr;
  clu_word_t                                             table_wdata;
  clu_word_t                                             table_rdata;
  logic                                                  ready_unused;
  logic                                                  level_unused;
  logic                                                  halt_unused;
  logic                                                  op_unused;

  logic                                                  in_block_q;
  logic                                                  s1_valid_q;
  clu_item_t                                             s1_item_q;
  logic                                                  s2_valid_q;
  clu_item_t                                             s2_item_q;
  logic                                                  s3_valid_q;
  clu_item_t                                             s3_item_q;
  logic                                                  swap_active_q;
  logic                                                  swap_write_q;
  logic       [        ENTRY_W-1:0]                      swap_index_q;
  logic       [         BEAM_W-1:0]                      swap_read_beam_q;
  logic       [         BEAM_W-1:0]                      swap_write_beam_q;
  logic       [  TABLE_LATENCY-1:0]                      load_track_q;
  logic       [  TABLE_LATENCY-1:0][        ENTRY_W-1:0] load_index_q;

  // The queue side takes every record, and no memory work is done here
  assign ready_unused = cq_clu_cand_ready || cq_clu_trig_ready;
  assign halt_unused  = ctrl_all_halt;
  assign level_unused = in_full || (|in_level);

  // The table takes the step flags, so the decoded operation only names the
  // cycle's operation for the checker
  assign op_unused = ^op;

  // Buffer the detections
  mfrb_fifo #(
    .WIDTH(DET_W),
    .DEPTH(IN_DEPTH)
  ) u_in_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (trl_clu_valid),
    .in_ready (clu_trl_ready),
    .in_data  (trl_clu_det),
    .out_valid(in_valid),
    .out_ready(in_take),
    .out_data (in_det),
    .level    (in_level),
    .full     (in_full),
    .empty    (in_empty)
  );

  // Precompute the link bounds of the next item
  always_comb begin
    in_item = '0;
    in_item.det = in_det;
    in_item.block_start = !in_block_q;
    in_item.trig = in_det.snr >= in_det.trig_thresh;
    in_item.x = width_code(in_det.pass, in_det.width);
    in_item.t_plus = in_det.time_seq + SEQ_W'(in_det.cfg.clus_time_link);
    in_item.t_minus = in_det.time_seq - SEQ_W'(in_det.cfg.clus_time_link);
    in_item.dm_plus = DM_LINK_W'(in_det.dm) + DM_LINK_W'(in_det.cfg.clus_dm_link);
    in_item.dm_minus = $signed(DM_LOW_W'(in_det.dm)) - $signed(DM_LOW_W'(in_det.cfg.clus_dm_link));
    in_item.x_plus = X_LINK_W'(in_item.x) + X_LINK_W'(in_det.cfg.clus_width_link);
    in_item.x_minus = $signed(X_LOW_W'(in_item.x)) - $signed(X_LOW_W'(in_det.cfg.clus_width_link));
    in_item.wm_off = wm_offset(in_det.block_end_seq[WM_OFF_W-1:0], in_det.pass);
  end

  // Move items between the stages. A detection waits in the friend stage
  // while the one ahead runs a sequence, and its relations follow every
  // table write, so it can move on in the cycle the sequence ends.
  assign s3_free = !s3_valid_q || s3_done;
  assign s2_move = s2_valid_q && s3_free;
  assign s1_load = s1_valid_q && !s1_item_q.block_start && (s2_valid_q ? s2_move : s3_free);
  assign s1_take = !s1_valid_q || s1_load;
  assign in_take = in_valid && s1_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      in_block_q <= 1'b0;
    end else if (in_take) begin
      in_block_q <= !in_det.block_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s1_valid_q <= 1'b0;
    end else if (s1_take) begin
      s1_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      s1_item_q <= in_item;
    end else if (s1_started) begin
      s1_item_q.block_start <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s2_valid_q <= 1'b0;
    end else if (s1_load || s2_move) begin
      s2_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s2_item_q <= s1_item_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s3_valid_q <= 1'b0;
    end else if (s2_move || s3_done) begin
      s3_valid_q <= s2_move;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_move) begin
      s3_item_q <= s2_item_q;
    end
  end

  // Compare in time, then find the friends and the placement
  mfrb_cluster_cmp u_cmp (
    .clk        (clk),
    .s1_item    (s1_item_q),
    .s1_load    (s1_load),
    .s2_item    (s2_item_q),
    .s2_move    (s2_move),
    .s3_item    (s3_item_q),
    .table_entry(table_entry),
    .table_valid(table_valid),
    .fwd        (fwd),
    .floor_valid(floor_valid),
    .floor_seq  (floor_seq),
    .s3_rel     (s3_rel),
    .s3_friend  (s3_friend),
    .s3_place   (s3_place),
    .s3_merge   (s3_merge),
    .s3_full    (s3_full),
    .s3_late    (s3_late)
  );

  // Working table of the beam in progress
  mfrb_cluster_table u_table (
    .clk          (clk),
    .rst_n        (rst_n),
    .op_step      (op_step),
    .op_clear     (ctrl_all_clear),
    .op_target    (op_target),
    .op_source    (op_source),
    .op_place     (op_place),
    .op_item      (s3_item_q),
    .op_rel       (s3_rel),
    .op_fold_entry(op_fold_entry),
    .op_fold_first(op_fold_first),
    .op_fold_last (op_fold_last),
    .op_fold_peak (op_fold_peak),
    .op_close     (op_close),
    .op_window    (op_window),
    .load_word    (table_rdata),
    .load_valid   (load_valid),
    .table_entry  (table_entry),
    .table_valid  (table_valid),
    .table_better (table_better),
    .table_earlier(table_earlier)
  );

  // Swap the working table with the RAM one entry a cycle, the old beam's
  // word written in the cycle that the new beam's word is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_active_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      swap_active_q <= 1'b0;
    end else if (ram_re || (swap_active_q && swap_index_q == LAST_ENTRY)) begin
      swap_active_q <= ram_re;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_re) begin
      swap_index_q <= '0;
      swap_write_q <= ram_we;
      swap_read_beam_q <= ram_raddr;
      swap_write_beam_q <= ram_waddr;
    end else if (swap_active_q) begin
      swap_index_q <= swap_index_q + 1'b1;
    end
  end

  assign table_re = swap_active_q;
  assign table_raddr = {swap_read_beam_q, swap_index_q};
  assign table_we = swap_active_q && swap_write_q;
  assign table_waddr = {swap_write_beam_q, swap_index_q};
  assign table_wdata.entry = table_entry[swap_index_q];
  assign table_wdata.earlier = table_earlier[swap_index_q];

  // Follow each read to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_track_q <= '0;
    end else if (ctrl_all_clear) begin
      load_track_q <= '0;
    end else if (table_re || (load_track_q != '0)) begin
      load_track_q <= {load_track_q[TABLE_LATENCY-2:0], table_re};
    end
  end

  always_ff @(posedge clk) begin
    if (table_re || (load_track_q != '0)) begin
      load_index_q <= {load_index_q[TABLE_LATENCY-2:0], swap_index_q};
    end
  end

  assign load_strobe = load_track_q[TABLE_LATENCY-1];
  assign load_target = CLUSTER_ENTRIES'(1) << load_index_q[TABLE_LATENCY-1];
  assign load_done   = load_strobe && (load_index_q[TABLE_LATENCY-1] == LAST_ENTRY);

  // Tables of all beams, one word an entry
  mfrb_ram_1r1w #(
    .DEPTH    (TABLE_DEPTH),
    .WIDTH    ($bits(clu_word_t)),
    .PIPELINED(1'b1)
  ) u_table_ram (
    .clk  (clk),
    .re   (table_re),
    .raddr(table_raddr),
    .rdata(table_rdata),
    .we   (table_we),
    .waddr(table_waddr),
    .wdata(table_wdata)
  );

  // Decide, close and release
  mfrb_cluster_seq u_seq (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (ctrl_all_clear),
    .rw_clu_generation  (rw_clu_generation),
    .fdmt_clu_issue     (fdmt_clu_issue),
    .fdmt_clu_issue_beam(fdmt_clu_issue_beam),
    .s1_valid           (s1_valid_q),
    .s1_item            (s1_item_q),
    .s2_valid           (s2_valid_q),
    .s2_move            (s2_move),
    .s2_is_det          (!s2_item_q.det.block_end),
    .s3_valid           (s3_valid_q),
    .s3_item            (s3_item_q),
    .s3_friend          (s3_friend),
    .s3_place           (s3_place),
    .s3_merge           (s3_merge),
    .s3_full            (s3_full),
    .s3_late            (s3_late),
    .table_entry        (table_entry),
    .table_valid        (table_valid),
    .table_better       (table_better),
    .table_earlier      (table_earlier),
    .op                 (op),
    .op_step            (op_step),
    .op_target          (op_target),
    .op_source          (op_source),
    .op_place           (op_place),
    .op_fold_entry      (op_fold_entry),
    .op_fold_first      (op_fold_first),
    .op_fold_last       (op_fold_last),
    .op_fold_peak       (op_fold_peak),
    .op_close           (op_close),
    .op_window          (op_window),
    .load_valid         (load_valid),
    .load_strobe        (load_strobe),
    .load_target        (load_target),
    .load_done          (load_done),
    .ram_re             (ram_re),
    .ram_raddr          (ram_raddr),
    .ram_we             (ram_we),
    .ram_waddr          (ram_waddr),
    .floor_valid        (floor_valid),
    .floor_seq          (floor_seq),
    .seq_idle           (seq_idle),
    .s3_done            (s3_done),
    .s1_started         (s1_started),
    .fwd                (fwd),
    .clu_cq_cand_valid  (clu_cq_cand_valid),
    .clu_cq_cand        (clu_cq_cand),
    .clu_cq_trig_valid  (clu_cq_trig_valid),
    .clu_cq_trig        (clu_cq_trig),
    .clu_cq_cand_blk    (clu_cq_cand_blk),
    .clu_cq_trig_blk    (clu_cq_trig_blk),
    .clu_cq_beam_clear  (clu_cq_beam_clear),
    .clu_cq_clear_beam  (clu_cq_clear_beam),
    .clu_ctrl_evict     (clu_ctrl_evict),
    .clu_ctrl_late_drop (clu_ctrl_late_drop)
  );

  assign clu_ctrl_idle = in_empty && !s1_valid_q && !s2_valid_q && !s3_valid_q && seq_idle &&
                         !clu_cq_cand_valid && !clu_cq_trig_valid && !clu_cq_beam_clear &&
                         !clu_ctrl_evict && !clu_ctrl_late_drop;

endmodule
