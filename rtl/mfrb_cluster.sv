// Cluster unit

module mfrb_cluster
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_all_halt,
  input  logic                        ctrl_all_clear,
  input  logic                        trl_clu_valid,
  input  det_t                        trl_clu_det,
  output logic                        clu_trl_ready,
  output logic                        clu_cq_cand_valid,
  output rec_candidate_t              clu_cq_cand,
  input  logic                        cq_clu_cand_ready,
  output logic                        clu_cq_trig_valid,
  output cut_req_t                    clu_cq_trig,
  input  logic                        cq_clu_trig_ready,
  output clu_blk_t                    clu_cq_cand_blk,
  output clu_blk_t                    clu_cq_trig_blk,
  output logic                        clu_cq_beam_clear,
  output logic           [BEAM_W-1:0] clu_cq_clear_beam,
  output logic                        clu_ctrl_evict,
  output logic                        clu_ctrl_late_drop,
  output logic                        clu_ctrl_idle
);

  localparam int unsigned DET_W = $bits(det_t);
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned IN_LEVEL_W = $clog2(IN_DEPTH + 1);

  logic                                                  in_valid;
  det_t                                                  in_det;
  logic                                                  in_take;
  logic       [     IN_LEVEL_W-1:0]                      in_level;
  logic                                                  in_full;
  logic                                                  in_empty;
  clu_item_t                                             in_item;
  logic                                                  s1_load;
  logic                                                  s1_take;
  clu_rel_t   [CLUSTER_ENTRIES-1:0]                      s2_rel;
  logic                                                  s2_late;
  clu_fwd_t                                              s2_fwd;
  logic                                                  s2_done;
  logic                                                  s1_started;
  logic                                                  seq_idle;
  clu_op_e                                               op;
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
  clu_table_t                                            ram_wdata;
  clu_table_t                                            ram_rdata;
  logic                                                  ready_unused;
  logic                                                  level_unused;
  logic                                                  halt_unused;

  logic                                                  in_block_q;
  logic                                                  s1_valid_q;
  clu_item_t                                             s1_item_q;
  logic                                                  s2_valid_q;
  clu_item_t                                             s2_item_q;

  // The queue side takes every record, and no memory work is done here
  assign ready_unused = cq_clu_cand_ready || cq_clu_trig_ready;
  assign halt_unused  = ctrl_all_halt;
  assign level_unused = in_full || (|in_level);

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

  // Move items between the stages
  assign s1_load = s1_valid_q && !s1_item_q.block_start && seq_idle && (!s2_valid_q || s2_done);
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
    end else if (s1_load || s2_done) begin
      s2_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s2_item_q <= s1_item_q;
    end
  end

  // Compare the next detection with the working table
  mfrb_cluster_cmp u_cmp (
    .clk        (clk),
    .s1_item    (s1_item_q),
    .table_entry(table_entry),
    .floor_valid(floor_valid),
    .floor_seq  (floor_seq),
    .s2_time    (s2_item_q.det.time_seq),
    .s1_load    (s1_load),
    .s1_fwd     (s2_fwd),
    .s2_rel     (s2_rel),
    .s2_late    (s2_late)
  );

  // Working table of the beam in progress
  mfrb_cluster_table u_table (
    .clk          (clk),
    .rst_n        (rst_n),
    .op           (op),
    .op_target    (op_target),
    .op_source    (op_source),
    .op_place     (op_place),
    .op_item      (s2_item_q),
    .op_rel       (s2_rel),
    .op_fold_entry(op_fold_entry),
    .op_fold_first(op_fold_first),
    .op_fold_last (op_fold_last),
    .op_fold_peak (op_fold_peak),
    .op_close     (op_close),
    .op_window    (op_window),
    .load_table   (ram_rdata),
    .load_valid   (load_valid),
    .table_entry  (table_entry),
    .table_valid  (table_valid),
    .table_better (table_better),
    .table_earlier(table_earlier)
  );

  // Tables of the other beams
  assign ram_wdata.entry   = table_entry;
  assign ram_wdata.earlier = table_earlier;

  mfrb_ram_1r1w #(
    .DEPTH(NUM_BEAMS),
    .WIDTH($bits(clu_table_t))
  ) u_table_ram (
    .clk  (clk),
    .re   (ram_re),
    .raddr(ram_raddr),
    .rdata(ram_rdata),
    .we   (ram_we),
    .waddr(ram_waddr),
    .wdata(ram_wdata)
  );

  // Decide, close and release
  mfrb_cluster_seq u_seq (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .s1_valid          (s1_valid_q),
    .s1_item           (s1_item_q),
    .s2_valid          (s2_valid_q),
    .s2_item           (s2_item_q),
    .s2_rel            (s2_rel),
    .s2_late           (s2_late),
    .table_entry       (table_entry),
    .table_valid       (table_valid),
    .table_better      (table_better),
    .table_earlier     (table_earlier),
    .op                (op),
    .op_target         (op_target),
    .op_source         (op_source),
    .op_place          (op_place),
    .op_fold_entry     (op_fold_entry),
    .op_fold_first     (op_fold_first),
    .op_fold_last      (op_fold_last),
    .op_fold_peak      (op_fold_peak),
    .op_close          (op_close),
    .op_window         (op_window),
    .load_valid        (load_valid),
    .ram_re            (ram_re),
    .ram_raddr         (ram_raddr),
    .ram_we            (ram_we),
    .ram_waddr         (ram_waddr),
    .floor_valid       (floor_valid),
    .floor_seq         (floor_seq),
    .seq_idle          (seq_idle),
    .s2_done           (s2_done),
    .s1_started        (s1_started),
    .s2_fwd            (s2_fwd),
    .clu_cq_cand_valid (clu_cq_cand_valid),
    .clu_cq_cand       (clu_cq_cand),
    .clu_cq_trig_valid (clu_cq_trig_valid),
    .clu_cq_trig       (clu_cq_trig),
    .clu_cq_cand_blk   (clu_cq_cand_blk),
    .clu_cq_trig_blk   (clu_cq_trig_blk),
    .clu_cq_beam_clear (clu_cq_beam_clear),
    .clu_cq_clear_beam (clu_cq_clear_beam),
    .clu_ctrl_evict    (clu_ctrl_evict),
    .clu_ctrl_late_drop(clu_ctrl_late_drop)
  );

  assign clu_ctrl_idle = in_empty && !s1_valid_q && !s2_valid_q && seq_idle &&
                         !clu_cq_cand_valid && !clu_cq_trig_valid && !clu_cq_beam_clear &&
                         !clu_ctrl_evict && !clu_ctrl_late_drop;

endmodule
