// Trial unit

module mfrb_trial
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_all_halt,
  input  logic                        ctrl_all_clear,
  input  cfg_commit_t                 ctrl_all_commit,
  input  bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  // verilator lint_off UNUSEDSIGNAL
  // Only the plane base is used here.
  input  mem_cfg_t                    ctrl_all_mem_cfg,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                        rw_trl_gap_valid,
  input  logic        [   BEAM_W-1:0] rw_trl_gap_beam,
  input  logic        [    SEQ_W-1:0] rw_trl_gap_seq,
  input  logic        [    SEQ_W-1:0] rw_trl_gap_next,
  input  logic                        fdmt_trl_valid,
  input  fdmt_row_t                   fdmt_trl_row,
  output logic                        trl_fdmt_ready,
  output logic                        trl_mm_rd_valid,
  output mm_rd_req_t                  trl_mm_rd_req,
  input  logic                        mm_trl_rd_ready,
  input  logic                        mm_trl_rd_valid,
  input  mm_rd_data_t                 mm_trl_rd_data,
  output logic                        trl_mm_wr_valid,
  output mm_wr_beat_t                 trl_mm_wr_beat,
  input  logic                        mm_trl_wr_ready,
  input  logic                        mm_trl_wr_done,
  // verilator lint_off UNUSEDSIGNAL
  // The memory manager reports write errors to control itself.
  input  logic                        mm_trl_wr_done_err,
  // verilator lint_on UNUSEDSIGNAL
  output logic                        trl_clu_valid,
  output det_t                        trl_clu_det,
  input  logic                        clu_trl_ready,
  output logic                        trl_ctrl_idle,
  output logic                        trl_ctrl_block_done
);

  localparam int unsigned ROW_DEPTH = 64;
  localparam int unsigned ROW_LEVEL_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STATS_LATENCY = 13;
  localparam int unsigned SNR_LATENCY = 7;
  localparam int unsigned PREV_DELAY = STATS_LATENCY + SNR_LATENCY - 1;

  // Input side
  logic expect_first_q;
  logic [CTX_W-1:0] block_tag_q;
  logic in_take;
  logic ctx_in_room;
  logic [CTX_W-1:0] ctx_in_tag;
  trl_row_t row_push;
  logic row_in_ready;
  logic row_head_valid;
  logic row_head_ready;
  trl_row_t row_head;
  logic row_empty;
  logic flush_q;

  // verilator lint_off UNUSEDSIGNAL
  // The row and record FIFOs are bounded by ready and credits, so their
  // levels are not needed.
  logic [ROW_LEVEL_W-1:0] row_level;
  logic row_full;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_full;
  logic out_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Contexts
  trl_ctx_t [NUM_CTX-1:0] ctx_all;
  // verilator lint_off UNUSEDSIGNAL
  // Each user reads only some fields of a context.
  trl_ctx_t ctx_head;
  trl_ctx_t ctx_peak;
  trl_ctx_t ctx_mark;
  // verilator lint_on UNUSEDSIGNAL
  logic [CTX_W:0] ctx_fetch_ptr;
  logic ctx_busy;

  // Issue
  logic [TRL_BEAT_W-1:0] gap_q;
  logic head_group_start;
  logic head_even;
  logic issue;
  logic buf_iss_ready;
  logic wr_iss_ready;
  logic [PREV_DELAY:1] prev_valid_q;
  logic [PREV_DELAY:1][GROUP_ROW_W-1:0] prev_offset_q;
  logic iss_buf_read;
  logic iss_buf_free;
  logic [OUT_LEVEL_W-1:0] out_credit_q;
  logic out_take;
  logic [1:0] out_give;

  // Datapath
  logic stat_snr_valid;
  trl_info_t stat_snr_info;
  row_word_t [TRL_LANES-1:0] stat_snr_sample;
  logic [STATS_W-1:0] stat_snr_mean;
  logic [RECIP_PRODUCT_W-1:0] stat_snr_recip;
  logic [LEAD_W-1:0] stat_snr_lead;
  logic snr_box_valid;
  trl_info_t snr_box_info;
  value_t [TRL_LANES-1:0] snr_box_value;
  logic [TRL_LANES-1:0][CODE_W-1:0] snr_box_code;
  logic [PREV_LEN-1:0][CODE_W-1:0] buf_box_code;
  logic box_peak_valid;
  trl_info_t box_peak_info;
  logic [TRL_LANES-1:0][NUM_WIDTHS-1:0][SNR_W-1:0] box_peak_snr;
  logic peak_out_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The beat index of a finished row is always the last one.
  trl_info_t peak_out_info;
  // verilator lint_on UNUSEDSIGNAL
  trl_peak_t peak_out_best;
  logic stat_busy;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the drops and restarts of the gap queues.
  logic ctx_chk_gap_drop;
  logic ctx_chk_gap_restart;
  // verilator lint_on UNUSEDSIGNAL
  logic snr_busy;
  logic box_busy;
  logic peak_busy;
  logic fetch_busy;
  logic fetch_mem_busy;
  logic wr_busy;
  logic wr_mem_busy;

  // Output side
  logic mark_q;
  logic [CTX_W-1:0] mark_tag_q;
  logic det_push;
  det_t det_next;
  det_t mark_next;
  logic out_push;
  det_t out_push_det;
  logic out_valid;
  logic out_pop;
  logic out_empty;
  logic pipe_busy;
  logic mem_busy;

  // Take rows, opening a context with the first row of each block
  assign trl_fdmt_ready = row_in_ready && !flush_q && (!expect_first_q || ctx_in_room);
  assign in_take = fdmt_trl_valid && trl_fdmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first_q <= 1'b1;
      block_tag_q <= '0;
    end else if (ctrl_all_clear) begin
      expect_first_q <= 1'b1;
      block_tag_q <= '0;
    end else if (in_take) begin
      expect_first_q <= fdmt_trl_row.last;
      if (expect_first_q) begin
        block_tag_q <= ctx_in_tag;
      end
    end
  end

  assign row_push = '{
          tag: expect_first_q ? ctx_in_tag : block_tag_q,
          row: fdmt_trl_row.row,
          last: fdmt_trl_row.last,
          sample : fdmt_trl_row.sample
      };

  mfrb_trial_ctx u_ctx (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (ctrl_all_clear),
    .ctrl_all_commit    (ctrl_all_commit),
    .ctrl_all_bank_info (ctrl_all_bank_info),
    .in_ctx_alloc       (in_take && expect_first_q),
    .in_ctx_blk         (fdmt_trl_row.blk),
    .out_ctx_free       (mark_q),
    .rw_trl_gap_valid   (rw_trl_gap_valid),
    .rw_trl_gap_beam    (rw_trl_gap_beam),
    .rw_trl_gap_seq     (rw_trl_gap_seq),
    .rw_trl_gap_next    (rw_trl_gap_next),
    .ctx_in_room        (ctx_in_room),
    .ctx_in_tag         (ctx_in_tag),
    .ctx_fetch_ptr      (ctx_fetch_ptr),
    .ctx_all            (ctx_all),
    .ctx_ctrl_busy      (ctx_busy),
    .ctx_chk_gap_drop   (ctx_chk_gap_drop),
    .ctx_chk_gap_restart(ctx_chk_gap_restart)
  );

  mfrb_fifo_ram #(
    .WIDTH($bits(trl_row_t)),
    .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_take),
    .in_ready (row_in_ready),
    .in_data  (row_push),
    .out_valid(row_head_valid),
    .out_ready(row_head_ready),
    .out_data (row_head),
    .level    (row_level),
    .full     (row_full),
    .empty    (row_empty)
  );

  // Drop whatever is queued after a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      flush_q <= 1'b1;
    end else if (row_empty && out_empty) begin
      flush_q <= 1'b0;
    end
  end

  // Issue a row every fourth cycle at most. A new row group waits for its
  // plane data and does not start under halt.
  assign ctx_head = ctx_all[row_head.tag];
  assign head_group_start = row_head.row[GROUP_ROW_W-1:0] == '0;
  assign head_even = !row_head.row[0];
  assign issue = row_head_valid && !flush_q && (gap_q == '0) && buf_iss_ready &&
                 (!head_even || wr_iss_ready) && (out_credit_q >= OUT_LEVEL_W'(2)) &&
                 !(ctrl_all_halt && head_group_start);
  assign row_head_ready = issue || flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (ctrl_all_clear) begin
      gap_q <= '0;
    end else if (issue) begin
      gap_q <= TRL_BEAT_W'(TRL_BEATS - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Read the earlier samples so that they meet the first beat of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      prev_valid_q <= '0;
    end else begin
      prev_valid_q <= {prev_valid_q[PREV_DELAY-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      prev_offset_q[1] <= row_head.row[GROUP_ROW_W-1:0];
    end
    for (int stage = 2; stage <= PREV_DELAY; stage++) begin
      if (prev_valid_q[stage-1]) begin
        prev_offset_q[stage] <= prev_offset_q[stage-1];
      end
    end
  end

  assign iss_buf_read = prev_valid_q[PREV_DELAY];
  assign iss_buf_free = iss_buf_read && (prev_offset_q[PREV_DELAY] == '1);

  mfrb_trial_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_halt      (ctrl_all_halt),
    .ctrl_all_clear     (ctrl_all_clear),
    .ctrl_plane_base    (ctrl_all_mem_cfg.plane_base),
    .ctx_all            (ctx_all),
    .ctx_alloc_ptr      (ctx_fetch_ptr),
    .trl_mm_rd_valid    (trl_mm_rd_valid),
    .trl_mm_rd_req      (trl_mm_rd_req),
    .mm_trl_rd_ready    (mm_trl_rd_ready),
    .mm_trl_rd_valid    (mm_trl_rd_valid),
    .mm_trl_rd_data     (mm_trl_rd_data),
    .mm_trl_wr_done     (mm_trl_wr_done),
    .wr_fetch_mark_sent (trl_mm_wr_valid && mm_trl_wr_ready && trl_mm_wr_beat.mark),
    .buf_iss_ready      (buf_iss_ready),
    .iss_buf_next       (issue && (row_head.row[GROUP_ROW_W-1:0] == '1)),
    .iss_buf_read       (iss_buf_read),
    .iss_buf_offset     (prev_offset_q[PREV_DELAY]),
    .iss_buf_free       (iss_buf_free),
    .buf_box_code       (buf_box_code),
    .fetch_ctrl_busy    (fetch_busy),
    .fetch_ctrl_mem_busy(fetch_mem_busy)
  );

  // Row datapath
  mfrb_trial_stats u_stats (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_clear   (ctrl_all_clear),
    .iss_stat_valid   (issue),
    .iss_stat_row     (row_head),
    .iss_stat_beam    (ctx_head.beam),
    .iss_stat_pass    (ctx_head.pass),
    .iss_stat_first   (ctx_head.first),
    .iss_stat_age     (ctx_head.age),
    .iss_stat_gap_dist(ctx_head.gap_dist),
    .stat_snr_valid   (stat_snr_valid),
    .stat_snr_info    (stat_snr_info),
    .stat_snr_sample  (stat_snr_sample),
    .stat_snr_mean    (stat_snr_mean),
    .stat_snr_recip   (stat_snr_recip),
    .stat_snr_lead    (stat_snr_lead),
    .stat_ctrl_busy   (stat_busy)
  );

  mfrb_trial_snr u_snr (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_all_clear (ctrl_all_clear),
    .stat_snr_valid (stat_snr_valid),
    .stat_snr_info  (stat_snr_info),
    .stat_snr_sample(stat_snr_sample),
    .stat_snr_mean  (stat_snr_mean),
    .stat_snr_recip (stat_snr_recip),
    .stat_snr_lead  (stat_snr_lead),
    .snr_box_valid  (snr_box_valid),
    .snr_box_info   (snr_box_info),
    .snr_box_value  (snr_box_value),
    .snr_box_code   (snr_box_code),
    .snr_ctrl_busy  (snr_busy)
  );

  mfrb_trial_wr u_wr (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .ctrl_plane_base (ctrl_all_mem_cfg.plane_base),
    .ctx_all         (ctx_all),
    .iss_wr_reserve  (issue && head_even),
    .wr_iss_ready    (wr_iss_ready),
    .snr_box_valid   (snr_box_valid),
    .snr_box_info    (snr_box_info),
    .snr_box_code    (snr_box_code),
    .trl_mm_wr_valid (trl_mm_wr_valid),
    .trl_mm_wr_beat  (trl_mm_wr_beat),
    .mm_trl_wr_ready (mm_trl_wr_ready),
    .wr_ctrl_busy    (wr_busy),
    .wr_ctrl_mem_busy(wr_mem_busy)
  );

  mfrb_trial_box u_box (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .snr_box_valid (snr_box_valid),
    .snr_box_info  (snr_box_info),
    .snr_box_value (snr_box_value),
    .buf_box_code  (buf_box_code),
    .box_peak_valid(box_peak_valid),
    .box_peak_info (box_peak_info),
    .box_peak_snr  (box_peak_snr),
    .box_ctrl_busy (box_busy)
  );

  mfrb_trial_peak u_peak (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .box_peak_valid(box_peak_valid),
    .box_peak_info (box_peak_info),
    .box_peak_snr  (box_peak_snr),
    .ctx_all       (ctx_all),
    .peak_out_valid(peak_out_valid),
    .peak_out_info (peak_out_info),
    .peak_out_best (peak_out_best),
    .peak_ctrl_busy(peak_busy)
  );

  // Form the detection of a row block
  assign ctx_peak = ctx_all[peak_out_info.tag];

  always_comb begin
    det_next = '0;
    det_next.beam = ctx_peak.beam;
    det_next.pass = ctx_peak.pass;
    det_next.block_end_seq = block_last_seq(ctx_peak.start, ctx_peak.pass);
    det_next.first = ctx_peak.first;
    det_next.epoch_count = ctx_peak.epoch_count;
    det_next.cfg = ctx_peak.cfg;
    det_next.dm = DM_W'(peak_out_info.row);
    det_next.width = peak_out_best.width;
    det_next.time_seq = {ctx_peak.start[SEQ_W-1:BLOCK_LEN_W], peak_out_best.sample} << ctx_peak.pass;
    det_next.snr = peak_out_best.snr;
    det_next.trig_thresh = ctx_peak.trig_thresh[ctx_peak.sample_bank[peak_out_best.sample]];
  end

  assign det_push = peak_out_valid && peak_out_best.hit;

  // Close the block with its end marker one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= peak_out_valid && peak_out_info.last;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_out_valid && peak_out_info.last) begin
      mark_tag_q <= peak_out_info.tag;
    end
  end

  assign ctx_mark = ctx_all[mark_tag_q];

  always_comb begin
    mark_next = '0;
    mark_next.block_end = 1'b1;
    mark_next.beam = ctx_mark.beam;
    mark_next.pass = ctx_mark.pass;
    mark_next.block_end_seq = block_last_seq(ctx_mark.start, ctx_mark.pass);
    mark_next.first = ctx_mark.first;
    mark_next.epoch_count = ctx_mark.epoch_count;
    mark_next.cfg = ctx_mark.cfg;
  end

  assign out_push = det_push || mark_q;
  assign out_push_det = mark_q ? mark_next : det_next;

  mfrb_fifo #(
    .WIDTH($bits(det_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (out_in_ready),
    .in_data  (out_push_det),
    .out_valid(out_valid),
    .out_ready(out_pop),
    .out_data (trl_clu_det),
    .level    (out_level),
    .full     (out_full),
    .empty    (out_empty)
  );

  assign trl_clu_valid = out_valid && !flush_q;
  assign out_pop = out_valid && (clu_trl_ready || flush_q);
  assign trl_ctrl_block_done = trl_clu_valid && clu_trl_ready && trl_clu_det.block_end;

  // Reserve record room at issue, one entry a row and one more for the marker
  assign out_take = issue;
  assign out_give = 2'(peak_out_valid && !peak_out_best.hit) + 2'(out_pop && !flush_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q <= OUT_LEVEL_W'(OUT_DEPTH);
    end else if (ctrl_all_clear) begin
      out_credit_q <= OUT_LEVEL_W'(OUT_DEPTH);
    end else if (out_take || (out_give != '0)) begin
      out_credit_q <= out_credit_q - (out_take ? OUT_LEVEL_W'(1) + OUT_LEVEL_W'(row_head.last) : '0) +
                      OUT_LEVEL_W'(out_give);
    end
  end

  // Report idle. Under halt only memory work counts, because rows of an
  // unfinished group may wait here until the clear.
  assign pipe_busy = stat_busy || snr_busy || box_busy || peak_busy || mark_q ||
                     (prev_valid_q != '0);
  assign mem_busy = fetch_mem_busy || wr_mem_busy;
  assign trl_ctrl_idle = ctrl_all_halt ? !(pipe_busy || mem_busy) :
                         !(pipe_busy || mem_busy || !row_empty || ctx_busy || fetch_busy ||
                           wr_busy || !out_empty || flush_q);

endmodule
