// FDMT block scheduler checker

module mfrb_fdmt_sched_chk
  import mfrb_pkg::*;
(
  input logic                                                         clk,
  input logic                                                         rst_n,
  input logic                                                         ctrl_all_halt,
  input logic                                                         ctrl_all_clear,
  input ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0]                  rw_all_ring_state,
  input logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][      SEQ_W-1:0] rd_rw_oldest,
  input logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]                  rd_rw_oldest_valid,
  input logic                                                         sch_rd_valid,
  input fdmt_blk_t                                                    sch_rd_blk,
  input logic                                                         rd_sch_ready,
  input logic                                                         rd_sch_read_done,
  input logic        [   BEAM_W-1:0]                                  rd_sch_read_beam,
  input logic        [   PASS_W-1:0]                                  rd_sch_read_pass,
  input logic                                                         off_sch_done_valid,
  input fdmt_blk_t                                                    off_sch_done_blk,
  input logic                                                         fdmt_ctrl_block_start,
  input logic                                                         fdmt_ctrl_block_done,
  input fdmt_blk_t                                                    fdmt_ctrl_block,
  input logic                                                         sch_ctrl_idle,
  input logic                                                         s3_issue,
  input logic                                                         s3_skip,
  input fdmt_blk_t                                                    s3_blk,
  input logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][BLOCK_NUM_W-1:0] next_block_q
);

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;

  function automatic longint signed seq_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;

    diff = a - b;
    return longint'($signed(diff));
  endfunction

  function automatic longint signed pos_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                             logic [PASS_W-1:0] pass);
    return longint'($signed(pass_diff(a, b, pass)));
  endfunction

  // Shadow of the blocks handed out
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            shadow_busy;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            shadow_reading;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            shadow_seen;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] shadow_start;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            shadow_renewed;
  ring_state_t                                            issue_ring;
  logic                                                   issue_same_epoch;
  logic                                                   sch_fire;

  // Ring state of the previous cycle
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            ring_started_q;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            ring_generation_q;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] ring_epoch_q;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            ring_restart;
  logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][      1:0] ring_restarts_q;

  assign sch_fire   = sch_rd_valid && rd_sch_ready;
  assign issue_ring = rw_all_ring_state[s3_blk.beam][s3_blk.pass];

  // Detect every start and resynchronization of a ring
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_ring_beam
    for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_ring_pass
      ring_state_t ring;

      assign ring = rw_all_ring_state[beam][pass];
      assign ring_restart[beam][pass] = ring.started &&
                                        (!ring_started_q[beam][pass] ||
                                         (ring.generation != ring_generation_q[beam][pass]) ||
                                         (ring.epoch != ring_epoch_q[beam][pass]));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_started_q[beam][pass] <= 1'b0;
          ring_generation_q[beam][pass] <= 1'b0;
          ring_epoch_q[beam][pass] <= '0;
        end else begin
          ring_started_q[beam][pass] <= ring.started;
          ring_generation_q[beam][pass] <= ring.generation;
          ring_epoch_q[beam][pass] <= ring.epoch;
        end
      end

      // New epochs come with a new generation, which the scheduler's restart
      // detection relies on
      a_epoch_generation :
      assert property (@(posedge clk) disable iff (!rst_n)
        ring.started && ring_started_q[beam][pass] && (ring.epoch != ring_epoch_q[beam][pass]) |->
        ring.generation != ring_generation_q[beam][pass]);

      // Count restarts per pass, modulo four
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n || ctrl_all_clear) begin
          ring_restarts_q[beam][pass] <= '0;
        end else if (ring_restart[beam][pass]) begin
          ring_restarts_q[beam][pass] <= ring_restarts_q[beam][pass] + 2'd1;
        end
      end
    end
  end

  // Tell epochs apart by the restarts seen since the last issue, because a
  // restart can return to the epoch sample of the last block
  assign issue_same_epoch = shadow_seen[s3_blk.beam][s3_blk.pass] &&
                            !shadow_renewed[s3_blk.beam][s3_blk.pass] &&
                            !ring_restart[s3_blk.beam][s3_blk.pass];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      shadow_busy <= '0;
      shadow_reading <= '0;
      shadow_seen <= '0;
      shadow_start <= '0;
      shadow_renewed <= '0;
    end else begin
      shadow_renewed <= shadow_renewed | ring_restart;
      if (s3_issue) begin
        shadow_busy[s3_blk.beam][s3_blk.pass] <= 1'b1;
        shadow_reading[s3_blk.beam][s3_blk.pass] <= 1'b1;
        shadow_seen[s3_blk.beam][s3_blk.pass] <= 1'b1;
        shadow_start[s3_blk.beam][s3_blk.pass] <= s3_blk.start;
        shadow_renewed[s3_blk.beam][s3_blk.pass] <= 1'b0;
      end
      if (rd_sch_read_done) begin
        shadow_reading[rd_sch_read_beam][rd_sch_read_pass] <= 1'b0;
      end
      if (off_sch_done_valid) begin
        shadow_busy[off_sch_done_blk.beam][off_sch_done_blk.pass] <= 1'b0;
      end
    end
  end

  // Quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !sch_rd_valid && !fdmt_ctrl_block_start &&
                   !fdmt_ctrl_block_done && (rd_rw_oldest_valid == '0));

  // Block held for the reader
  a_sch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    sch_rd_valid && !rd_sch_ready |=> sch_rd_valid && $stable(
      sch_rd_blk
  ));

  a_sch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      sch_rd_valid
  ) && (!sch_rd_valid || !$isunknown(
      sch_rd_blk
  )));

  // One block of a beam and pass at a time
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_issue |-> !shadow_busy[s3_blk.beam][s3_blk.pass]);

  // Aligned blocks, issued only when every sample is durable
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_issue |-> s3_blk.start[BLOCK_LEN_W-1:0] == '0);

  a_durable :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue |-> issue_ring.started && (pos_diff(
      issue_ring.durable, s3_blk.start, s3_blk.pass
  ) >= longint'(BLOCK_LEN)));

  // The first block of an epoch holds the epoch sample
  a_epoch_first :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue |-> pos_diff(
      s3_blk.start + SEQ_W'(BLOCK_LEN), issue_ring.epoch, s3_blk.pass
  ) > 0);

  a_epoch_flag :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue && (pos_diff(
      s3_blk.start, issue_ring.epoch, s3_blk.pass
  ) <= 0) |-> s3_blk.first);

  // Blocks of one epoch in order
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue && issue_same_epoch |-> pos_diff(
      s3_blk.start, shadow_start[s3_blk.beam][s3_blk.pass], s3_blk.pass
  ) >= longint'(BLOCK_LEN));

  a_next_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue && issue_same_epoch && (pos_diff(
      s3_blk.start, shadow_start[s3_blk.beam][s3_blk.pass], s3_blk.pass
  ) == longint'(BLOCK_LEN)) |-> !s3_blk.first);

  // The entry still holds the block in stage 3, whose successor it takes
  a_stage_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s3_issue || s3_skip |->
    {next_block_q[s3_blk.beam][s3_blk.pass], BLOCK_LEN_W'(0)} == s3_blk.start);

  // Completions and read releases belong to a block in flight
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    off_sch_done_valid |-> shadow_busy[off_sch_done_blk.beam][off_sch_done_blk.pass]);

  a_read_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_sch_read_done |-> shadow_reading[rd_sch_read_beam][rd_sch_read_pass]);

  // Start and completion never share the block report
  a_report_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fdmt_ctrl_block_start && fdmt_ctrl_block_done));

  a_report_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_issue |=> fdmt_ctrl_block_start && (fdmt_ctrl_block == $past(
      s3_blk
  )));

  // Idle outside a halt means no block in flight
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    sch_ctrl_idle && !ctrl_all_halt && !$past(
      ctrl_all_halt
  ) |-> (shadow_busy == '0));

  // Halt starts no new block
  a_halt :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_halt |-> !s3_issue);

  // Issue and skip every beam in key order, by end sample and then by pass.
  // Only the first block after a restart of the beam may have a smaller key.
  // The restart is taken from the ring state at the ports, never from the
  // scheduler, so that a restart the scheduler makes up is not excused.
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_order
    logic              taken;
    logic [ SEQ_W-1:0] block_end;
    logic              seen_q;
    logic              renewed_q;
    logic [ SEQ_W-1:0] end_q;
    logic [PASS_W-1:0] pass_q;
    logic              later;

    assign taken = (s3_issue || s3_skip) && (s3_blk.beam == BEAM_W'(beam));
    assign block_end = ((s3_blk.start + SEQ_W'(BLOCK_LEN)) << s3_blk.pass) - SEQ_W'(1);
    assign later = (seq_diff(
        block_end, end_q
    ) > 0) || ((block_end == end_q) && (s3_blk.pass > pass_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n || ctrl_all_clear) begin
        seen_q <= 1'b0;
        renewed_q <= 1'b0;
        end_q <= '0;
        pass_q <= '0;
      end else begin
        if (taken) begin
          seen_q <= 1'b1;
          end_q  <= block_end;
          pass_q <= s3_blk.pass;
        end
        if (taken || (|ring_restart[beam])) begin
          renewed_q <= |ring_restart[beam];
        end
      end
    end

    a_key_order :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      taken && seen_q && !renewed_q |-> later);

    // Keep the passes of a beam within one restart of each other
    for (genvar pass = 1; pass < NUM_PASSES; pass++) begin : g_spread
      logic [1:0] spread;

      assign spread = ring_restarts_q[beam][pass] - ring_restarts_q[beam][0];

      a_restart_spread :
      assert property (@(posedge clk) disable iff (!rst_n) spread != 2'd2);
    end
  end

  // The published oldest sample never asks for more than the reader needs
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
      localparam logic [PASS_W-1:0] PASS = PASS_W'(pass);

      logic [SEQ_W-1:0] need;
      logic             steady;

      assign need = shadow_start[beam][pass] - SEQ_W'(OVERLAP);
      assign steady = rw_all_ring_state[beam][pass].started && !shadow_renewed[beam][pass] &&
                      !ring_restart[beam][pass];

      a_oldest_reading :
      assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
        shadow_reading[beam][pass] && steady && $past(
          steady
      ) && rd_rw_oldest_valid[beam][pass] |-> pos_diff(
          rd_rw_oldest[beam][pass], need, PASS
      ) <= 0);

      a_oldest_issue :
      assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
        s3_issue && (s3_blk.beam == BEAM_W'(beam)) && (s3_blk.pass == PASS_W'(pass)) &&
        rd_rw_oldest_valid[beam][pass] && !ring_restart[beam][pass] && !$past(
          ring_restart[beam][pass]
      ) |-> pos_diff(
          rd_rw_oldest[beam][pass], s3_blk.start - SEQ_W'(OVERLAP), PASS
      ) <= 0);

      // Forward only inside an epoch, allowing two cycles to follow a restart
      a_oldest_forward :
      assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
        rd_rw_oldest_valid[beam][pass] && $past(
          rd_rw_oldest_valid[beam][pass]
      ) && !ring_restart[beam][pass] && !$past(
          ring_restart[beam][pass]
      ) && !$past(
          ring_restart[beam][pass], 2
      ) |-> pos_diff(
          rd_rw_oldest[beam][pass], $past(rd_rw_oldest[beam][pass]), PASS
      ) >= 0);
    end
  end

endmodule
