// Trial unit checker

module mfrb_trial_chk
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
  import mfrb_box_tab_pkg::SEED_WAIT;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     ctrl_all_halt,
  input logic                     ctrl_all_clear,
  input mem_cfg_t                 ctrl_all_mem_cfg,
  input logic                     fdmt_trl_valid,
  input fdmt_row_t                fdmt_trl_row,
  input logic                     trl_fdmt_ready,
  input logic                     trl_mm_rd_valid,
  input mm_rd_req_t               trl_mm_rd_req,
  input logic                     mm_trl_rd_ready,
  input logic                     mm_trl_rd_valid,
  input mm_rd_data_t              mm_trl_rd_data,
  input logic                     trl_mm_wr_valid,
  input mm_wr_beat_t              trl_mm_wr_beat,
  input logic                     mm_trl_wr_ready,
  input logic                     mm_trl_wr_done,
  input logic                     trl_clu_valid,
  input det_t                     trl_clu_det,
  input logic                     clu_trl_ready,
  input logic                     trl_ctrl_idle,
  input logic                     rw_trl_gap_valid,
  input logic        [BEAM_W-1:0] rw_trl_gap_beam,
  input logic        [ SEQ_W-1:0] rw_trl_gap_seq,
  input logic        [ SEQ_W-1:0] rw_trl_gap_next,
  input logic                     ctx_chk_gap_drop,
  input logic                     ctx_chk_gap_restart
);

  localparam int unsigned BUF_BEATS = 4 * PREV_SLOTS * GROUP_BEATS;
  localparam int unsigned PAIR_W = $clog2(NUM_DELAYS);
  localparam int unsigned PLANE_BEATS = NUM_BEAMS * 4 * NUM_DELAYS;
  localparam int unsigned PASS_GROUPS = NUM_GROUPS / 2;

  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0] start;
    logic first;
  } block_t;

  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [1:0] slot;
  } mark_t;

  // Rows of one pass
  function automatic logic [ROW_W-1:0] pass_first_row(logic [PASS_W-1:0] pass);
    case (pass)
      2'd0: return '0;
      2'd1: return ROW_W'(NUM_DELAYS);
      default: return ROW_W'(3 * NUM_DELAYS / 2);
    endcase
  endfunction

  function automatic logic [ROW_W-1:0] pass_last_row(logic [PASS_W-1:0] pass);
    case (pass)
      2'd0: return ROW_W'(NUM_DELAYS - 1);
      2'd1: return ROW_W'(3 * NUM_DELAYS / 2 - 1);
      default: return ROW_W'(2 * NUM_DELAYS - 1);
    endcase
  endfunction

  function automatic logic [PASS_W-1:0] group_pass(int unsigned group);
    if (group < PASS_GROUPS) return 2'd0;
    if (group < PASS_GROUPS + PASS_GROUPS / 2) return 2'd1;
    return 2'd2;
  endfunction

  logic in_take;
  logic out_take;
  logic rd_take;
  logic wr_take;
  logic expect_first_q;
  logic [ROW_W-1:0] next_row_q;
  block_t in_block_q;
  block_t out_queue[$];
  block_t wr_queue[$];
  mark_t mark_queue[$];
  logic [DM_W:0] last_dm_q;
  int unsigned wr_count_q;
  int unsigned rd_outstanding_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][3:0] slot_ok_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][EPOCH_W-1:0] out_epoch_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] out_epoch_seen_q;

  logic [MEM_ADDR_W-1:0] plane_first;
  logic [MEM_ADDR_W-1:0] rd_offset;
  logic [MEM_ADDR_W-1:0] wr_offset;
  logic rd_inside;
  logic wr_inside;
  logic rd_slot_ok;
  logic out_match;
  logic out_order_ok;
  logic wr_mark_ok;
  // Public so that the queue is not folded into the idle property, where the
  // simulator would copy it on each evaluation
  logic marks_owed  /* verilator public_flat_rd */;
  logic in_row_ok;
  logic out_settled;
  logic out_in_epoch;
  logic [EPOCH_W-1:0] out_age;
  block_t out_head;
  block_t wr_head;

  assign in_take = fdmt_trl_valid && trl_fdmt_ready;
  assign out_take = trl_clu_valid && clu_trl_ready;
  assign rd_take = trl_mm_rd_valid && mm_trl_rd_ready;
  assign wr_take = trl_mm_wr_valid && mm_trl_wr_ready;

  // Plane region in beats
  assign plane_first = MEM_ADDR_W'(ctrl_all_mem_cfg.plane_base) << (12 - MEM_BEAT_SHIFT);
  assign rd_offset = trl_mm_rd_req.addr - plane_first;
  assign wr_offset = trl_mm_wr_beat.addr - plane_first;
  assign rd_inside = (trl_mm_rd_req.addr >= plane_first) &&
                     (rd_offset + MEM_ADDR_W'(trl_mm_rd_req.len) < MEM_ADDR_W'(PLANE_BEATS));
  assign wr_inside = (trl_mm_wr_beat.addr >= plane_first) && (wr_offset < MEM_ADDR_W'(PLANE_BEATS));

  // A read needs a slot whose writes have completed since the last first block
  always_comb begin
    int unsigned beam;
    int unsigned slot;
    int unsigned group;
    beam = int'(rd_offset) >> (PAIR_W + 2);
    slot = int'(rd_offset[PAIR_W+:2]);
    group = int'(rd_offset[PAIR_W-1:GROUP_BEAT_W]);
    rd_slot_ok = rd_inside && (beam < NUM_BEAMS) && slot_ok_q[beam][group_pass(group)][slot];
  end

  // Expected rows of the input, in the order of the pass
  always_comb begin
    if (expect_first_q) begin
      in_row_ok = fdmt_trl_row.row == pass_first_row(fdmt_trl_row.blk.pass);
    end else begin
      in_row_ok = (fdmt_trl_row.row == next_row_q) && (fdmt_trl_row.blk.beam == in_block_q.beam) &&
                  (fdmt_trl_row.blk.pass == in_block_q.pass) &&
                  (fdmt_trl_row.blk.start == in_block_q.start);
    end
    in_row_ok = in_row_ok &&
        (fdmt_trl_row.last == (fdmt_trl_row.row == pass_last_row(fdmt_trl_row.blk.pass)));
  end

  // Records follow the blocks in arrival order
  always_comb begin
    out_head = (out_queue.size() != 0) ? out_queue[0] : '0;
    out_match = (out_queue.size() != 0) && (trl_clu_det.beam == out_head.beam) &&
                (trl_clu_det.pass == out_head.pass) && (trl_clu_det.first == out_head.first) &&
                (trl_clu_det.block_end_seq ==
                 ((out_head.start + SEQ_W'(BLOCK_LEN)) << out_head.pass) - SEQ_W'(1));
    out_order_ok = trl_clu_det.block_end ||
                   ((DM_W + 1)'(trl_clu_det.dm) > last_dm_q) || (last_dm_q == '1);
    out_age = block_diff(out_head.start[SEQ_W-1:BLOCK_LEN_W],
                         out_epoch_q[out_head.beam][out_head.pass], out_head.pass);
    out_in_epoch = !out_head.first && out_epoch_seen_q[out_head.beam][out_head.pass] &&
                   !out_age[EPOCH_W-1];
    out_settled = out_in_epoch &&
                  (out_age >= EPOCH_W'(SEED_WAIT[trl_clu_det.dm[TRIAL_W-1:GROUP_ROW_W]]) +
                       EPOCH_W'(TRIAL_WARM_BLOCKS + 1));
    marks_owed = mark_queue.size() != 0;
    wr_head = (wr_queue.size() != 0) ? wr_queue[0] : '0;
    wr_mark_ok = (wr_queue.size() != 0) &&
                 (trl_mm_wr_beat.mark ==
                  (wr_count_q + 1 == ((wr_head.pass == '0) ? NUM_DELAYS / 2 : NUM_DELAYS / 4)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first_q <= 1'b1;
      next_row_q <= '0;
      in_block_q <= '0;
      out_queue.delete();
      wr_queue.delete();
      mark_queue.delete();
      last_dm_q <= '1;
      wr_count_q <= 0;
      rd_outstanding_q <= 0;
      slot_ok_q <= '0;
      out_epoch_q <= '0;
      out_epoch_seen_q <= '0;
    end else if (ctrl_all_clear) begin
      expect_first_q <= 1'b1;
      next_row_q <= '0;
      out_queue.delete();
      wr_queue.delete();
      mark_queue.delete();
      last_dm_q <= '1;
      wr_count_q <= 0;
      rd_outstanding_q <= 0;
      slot_ok_q <= '0;
      out_epoch_q <= '0;
      out_epoch_seen_q <= '0;
    end else begin
      if (in_take) begin
        expect_first_q <= fdmt_trl_row.last;
        next_row_q <= fdmt_trl_row.row + 1'b1;
        if (expect_first_q) begin
          in_block_q <= '{
              beam: fdmt_trl_row.blk.beam,
              pass: fdmt_trl_row.blk.pass,
              start: fdmt_trl_row.blk.start,
              first: fdmt_trl_row.blk.first
          };
          out_queue.push_back('{beam: fdmt_trl_row.blk.beam, pass: fdmt_trl_row.blk.pass,
                              start: fdmt_trl_row.blk.start, first: fdmt_trl_row.blk.first});
          wr_queue.push_back('{beam: fdmt_trl_row.blk.beam, pass: fdmt_trl_row.blk.pass,
                             start: fdmt_trl_row.blk.start, first: fdmt_trl_row.blk.first});
        end
      end
      if (out_take) begin
        if (trl_clu_det.block_end) begin
          last_dm_q <= '1;
          if (out_head.first) begin
            out_epoch_q[out_head.beam][out_head.pass] <= out_head.start[SEQ_W-1:BLOCK_LEN_W];
            out_epoch_seen_q[out_head.beam][out_head.pass] <= 1'b1;
          end
          if (out_queue.size() != 0) begin
            void'(out_queue.pop_front());
          end
        end else begin
          last_dm_q <= (DM_W + 1)'(trl_clu_det.dm);
        end
      end

      // Attribute write beats to blocks and track completed slots
      if (wr_take && (wr_queue.size() != 0)) begin
        logic [1:0] slot;
        slot = wr_head.start[BLOCK_LEN_W+:2];
        if (wr_count_q == 0) begin
          if (wr_head.first) begin
            slot_ok_q[wr_head.beam][wr_head.pass] <= '0;
          end else begin
            slot_ok_q[wr_head.beam][wr_head.pass][slot] <= 1'b0;
          end
        end
        if (trl_mm_wr_beat.mark) begin
          mark_queue.push_back('{beam: wr_head.beam, pass: wr_head.pass, slot: slot});
          void'(wr_queue.pop_front());
          wr_count_q <= 0;
        end else begin
          wr_count_q <= wr_count_q + 1;
        end
      end
      if (mm_trl_wr_done && (mark_queue.size() != 0)) begin
        slot_ok_q[mark_queue[0].beam][mark_queue[0].pass][mark_queue[0].slot] <= 1'b1;
        void'(mark_queue.pop_front());
      end

      // Count read beats owed
      rd_outstanding_q <= rd_outstanding_q + (rd_take ? 32'(trl_mm_rd_req.len) + 1 : 0) -
                          (mm_trl_rd_valid ? 1 : 0);
    end
  end

  // Handshakes hold their payload
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_clu_valid && !clu_trl_ready |=> trl_clu_valid && $stable(
      trl_clu_det
  ));

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_mm_rd_valid && !mm_trl_rd_ready |=> trl_mm_rd_valid && $stable(
      trl_mm_rd_req
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_mm_wr_valid && !mm_trl_wr_ready |=> trl_mm_wr_valid && $stable(
      trl_mm_wr_beat
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trl_fdmt_ready, trl_mm_rd_valid, trl_mm_wr_valid, trl_clu_valid, trl_ctrl_idle}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !trl_clu_valid && !trl_mm_rd_valid &&
                                             !trl_mm_wr_valid && !trl_fdmt_ready);

  // Input rows come in the order of the pass
  m_in_rows :
  assume property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) in_take |-> in_row_ok);

  // Blocks start on a multiple of the block length
  m_in_aligned :
  assume property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    in_take |-> fdmt_trl_row.blk.start[BLOCK_LEN_W-1:0] == '0);

  // Block starts lie in the range of their pass
  m_in_range :
  assume property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) in_take |-> pass_wrap(
      fdmt_trl_row.blk.start, fdmt_trl_row.blk.pass
  ) == fdmt_trl_row.blk.start);

  // Records: detections in row order, then one marker for each block in turn
  a_out_block :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) out_take |-> out_match);

  a_out_one_per_row :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) out_take |-> out_order_ok);

  a_out_width :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_take && !trl_clu_det.block_end |-> trl_clu_det.width < 4'(NUM_WIDTHS));

  // A later block of an epoch never starts before the epoch's first block. The
  // settled test below reads a negative age as unsettled, not as a large one.
  a_out_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_take && trl_clu_det.block_end && !out_head.first |-> out_in_epoch)
  else
    $error(
        "block %0d of beam %0d pass %0d is %0d blocks from its epoch's first block %0d",
        out_head.start[SEQ_W-1:BLOCK_LEN_W],
        out_head.beam,
        out_head.pass,
        $signed(
            out_age
        ),
        out_epoch_q[out_head.beam][out_head.pass]
    );

  // A row group reports only from the second block after its seed
  a_out_settled :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_take && !trl_clu_det.block_end |-> out_settled);

  // Plane reads and writes stay in the plane and read only finished slots
  a_rd_burst :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_mm_rd_valid |-> (trl_mm_rd_req.len == MM_REQ_LEN_W'(GROUP_BEATS - 1)) &&
                        (trl_mm_rd_req.addr[GROUP_BEAT_W-1:0] == '0));

  a_rd_inside :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_mm_rd_valid |-> rd_inside);

  a_rd_slot :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) rd_take |-> rd_slot_ok);

  a_wr_inside :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_mm_wr_valid |-> wr_inside && (trl_mm_wr_beat.strb == '1));

  a_wr_mark :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) wr_take |-> wr_mark_ok);

  // Read data is requested only within the buffer and arrives only when owed
  a_rd_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_outstanding_q <= BUF_BEATS);

  a_rd_owed :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    mm_trl_rd_valid |-> rd_outstanding_q != 0);

  // An idle unit offers nothing
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_ctrl_idle && !ctrl_all_halt |-> !trl_mm_rd_valid && !trl_mm_wr_valid && !trl_clu_valid);

  // A halted unit is idle only when no write is offered and no completion or
  // read data is owed
  a_halt_idle :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    trl_ctrl_idle && ctrl_all_halt |-> !trl_mm_wr_valid && !marks_owed && (rd_outstanding_q == 0));

  // Track the newest gap and the last block looked up of every beam
  localparam int unsigned DROP_SAMPLES = (GAP_DEPTH - 1) * (GAP_SPAN_MIN + 1);
  localparam logic [SEQ_W-1:0] DROP_REACH = SEQ_W'(DROP_SAMPLES);

  logic report_valid_q;
  logic [BEAM_W-1:0] report_beam_q;
  logic [SEQ_W-1:0] report_seq_q;
  logic [SEQ_W-1:0] report_next_q;
  logic gap_back_q;
  logic [BEAM_W-1:0] flag_beam_q;
  logic [SEQ_W-1:0] flag_seq_q;
  logic [NUM_BEAMS-1:0] gap_seen_q;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] gap_next_q;
  logic [NUM_BEAMS-1:0] look_seen_q;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] look_end_q;
  logic [NUM_BEAMS-1:0][PASS_W-1:0] look_pass_q;
  logic [NUM_BEAMS-1:0] floor_valid_q;
  logic [NUM_BEAMS-1:0][SEQ_W-1:0] floor_q;
  logic look_take_q;
  fdmt_blk_t look_blk_q;
  logic look_take;
  logic [BEAM_W-1:0] look_beam;
  logic [SEQ_W-1:0] look_end;
  logic look_behind;
  logic look_same;
  logic look_back;
  logic floor_now_valid;
  logic [SEQ_W-1:0] floor_now;
  logic look_below;
  logic gap_behind;
  logic gap_back;
  logic [SEQ_W-1:0] gap_length;

  // Follow the gap unit, which takes each lookup and decides each report one
  // cycle after the ports, and flags a drop or a restart one cycle after that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      look_take_q    <= 1'b0;
    end else if (ctrl_all_clear) begin
      report_valid_q <= 1'b0;
      look_take_q    <= 1'b0;
    end else begin
      report_valid_q <= rw_trl_gap_valid;
      look_take_q    <= in_take && expect_first_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rw_trl_gap_valid) begin
      report_beam_q <= rw_trl_gap_beam;
      report_seq_q  <= rw_trl_gap_seq;
      report_next_q <= rw_trl_gap_next;
    end
    if (in_take && expect_first_q) begin
      look_blk_q <= fdmt_trl_row.blk;
    end
    gap_back_q  <= gap_back;
    flag_beam_q <= report_beam_q;
    flag_seq_q  <= report_seq_q;
  end

  assign look_take = look_take_q;
  assign look_beam = look_blk_q.beam;
  assign look_end = block_last_seq(look_blk_q.start, look_blk_q.pass);

  // A first block whose key is not above the beam's last block, or a gap
  // before the beam's newest gap, marks a restart at an earlier sample
  assign look_behind = seq_before(look_end, look_end_q[look_beam]);
  assign look_same = (look_end == look_end_q[look_beam]) && (look_blk_q.pass <= look_pass_q[look_beam]);
  assign look_back = look_blk_q.first && look_seen_q[look_beam] && (look_behind || look_same);
  assign gap_behind = seq_before(report_seq_q, gap_next_q[report_beam_q]);
  assign gap_back = report_valid_q && gap_seen_q[report_beam_q] && gap_behind;
  assign gap_length = rw_trl_gap_next - rw_trl_gap_seq;

  // A drop flagged in this cycle was decided in the previous one, so its
  // floor already binds a block taken now
  assign floor_now_valid = (ctx_chk_gap_drop && (flag_beam_q == look_beam)) || floor_valid_q[look_beam];
  assign floor_now = (ctx_chk_gap_drop && (flag_beam_q == look_beam)) ? flag_seq_q - DROP_REACH : floor_q[look_beam];
  assign look_below = seq_before(look_end, floor_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen_q    <= '0;
      look_seen_q   <= '0;
      floor_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      gap_seen_q    <= '0;
      look_seen_q   <= '0;
      floor_valid_q <= '0;
    end else begin
      if (report_valid_q) begin
        gap_seen_q[report_beam_q] <= 1'b1;
      end
      if (look_take) begin
        look_seen_q[look_beam] <= 1'b1;
      end
      if (ctx_chk_gap_drop) begin
        floor_valid_q[flag_beam_q] <= 1'b1;
      end
      if (look_take && look_back) begin
        floor_valid_q[look_beam] <= 1'b0;
      end
      if (gap_back) begin
        floor_valid_q[report_beam_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid_q) begin
      gap_next_q[report_beam_q] <= report_next_q;
    end
    if (ctx_chk_gap_drop) begin
      floor_q[flag_beam_q] <= flag_seq_q - DROP_REACH;
    end
    if (look_take) begin
      look_end_q[look_beam]  <= look_end;
      look_pass_q[look_beam] <= look_blk_q.pass;
    end
  end

  // A gap report covers 1 to 2^16 - 1 samples
  a_gap_length :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rw_trl_gap_valid |-> (gap_length != '0) && (gap_length < SEQ_W'(1 << 16)));

  // The gap unit restarts a queue only for a gap before the beam's newest gap
  a_gap_restart :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) ctx_chk_gap_restart |-> gap_back_q);

  // A full queue drops its oldest entry and keeps the next one, which starts
  // at least (GAP_DEPTH - 1) * (GAP_SPAN_MIN + 1) samples before the new gap.
  // Every later block of the beam, until a restart, must end at or after that
  // point, so that it takes the next entry and the dropped one cannot decide
  // its distance.
  a_gap_drop_safe :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    look_take && floor_now_valid && !look_back |-> !look_below);

endmodule
