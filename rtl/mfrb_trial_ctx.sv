// Trial block contexts

module mfrb_trial_ctx
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        ctrl_all_clear,
  input  cfg_commit_t                 ctrl_all_commit,
  input  bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  input  logic                        in_ctx_alloc,
  input  fdmt_blk_t                   in_ctx_blk,
  input  logic                        out_ctx_free,
  input  logic                        rw_trl_gap_valid,
  input  logic        [   BEAM_W-1:0] rw_trl_gap_beam,
  input  logic        [    SEQ_W-1:0] rw_trl_gap_seq,
  input  logic        [    SEQ_W-1:0] rw_trl_gap_next,
  output logic                        ctx_in_room,
  output logic        [    CTX_W-1:0] ctx_in_tag,
  output logic        [      CTX_W:0] ctx_fetch_ptr,
  output trl_ctx_t    [  NUM_CTX-1:0] ctx_all,
  output logic                        ctx_ctrl_busy,
  output logic                        ctx_chk_gap_drop,
  output logic                        ctx_chk_gap_restart
);

  logic [NUM_BANKS-1:0][SNR_W-1:0] trial_thresh_q;
  logic [NUM_BANKS-1:0][SNR_W-1:0] trig_thresh_q;
  blk_cfg_t [NUM_BANKS-1:0] blk_cfg_q;
  logic [CTX_W:0] alloc_ptr_q;
  logic [CTX_W:0] ready_ptr_q;
  logic [CTX_W:0] free_ptr_q;
  logic [2:1] alloc_q;
  logic [2:1][CTX_W-1:0] alloc_tag_q;
  fdmt_blk_t blk_s1;
  logic [BLOCK_LEN-1:0][BANK_W-1:0] sample_bank_s2;
  // verilator lint_off UNUSEDSIGNAL
  // The sample banks and the age of a context are kept apart, because they
  // arrive later.
  trl_ctx_t [NUM_CTX-1:0] block_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_CTX-1:0][BLOCK_LEN-1:0][BANK_W-1:0] sample_bank_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0] epoch_known_q;
  logic epoch_known_s1;
  logic [EPOCH_W-1:0] epoch_stored_s1;
  logic [EPOCH_W-1:0] block_index;
  logic [EPOCH_W-1:0] epoch_s1;
  logic [EPOCH_W-AGE_W-1:0] epoch_high_inv_s1;
  logic [EPOCH_W-AGE_W-1:0] high_keep_s1;
  logic [AGE_W:0] age_low_s1;
  logic high_same_s1;
  logic high_next_s1;
  logic [AGE_W-1:0] age_s1;
  logic [NUM_CTX-1:0][AGE_W-1:0] age_q;
  logic gap_busy;
  logic gap_done;
  logic [GAP_DIST_W-1:0] gap_dist;
  logic [NUM_CTX-1:0][GAP_DIST_W-1:0] gap_dist_q;

  // Store the fields of a committed set
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trial_thresh_q[bank] <= '0;
        trig_thresh_q[bank] <= '0;
        blk_cfg_q[bank] <= '0;
      end else if (ctrl_all_commit.valid && (ctrl_all_commit.bank == BANK_W'(bank))) begin
        trial_thresh_q[bank] <= ctrl_all_commit.set.trial_thresh;
        trig_thresh_q[bank] <= ctrl_all_commit.set.trig_thresh;
        blk_cfg_q[bank] <= '{
            clus_time_link: ctrl_all_commit.set.clus_time_link,
            clus_dm_link: ctrl_all_commit.set.clus_dm_link,
            clus_width_link: ctrl_all_commit.set.clus_width_link,
            clus_max_window: ctrl_all_commit.set.clus_max_window,
            cand_rate: ctrl_all_commit.set.cand_rate,
            trig_rate: ctrl_all_commit.set.trig_rate,
            rate_window: ctrl_all_commit.set.rate_window
        };
      end
    end
  end

  // Register the block of a new context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else if (ctrl_all_clear) begin
      alloc_q <= '0;
    end else begin
      alloc_q <= {alloc_q[1], in_ctx_alloc};
    end
  end

  always_ff @(posedge clk) begin
    if (in_ctx_alloc) begin
      blk_s1 <= in_ctx_blk;
      alloc_tag_q[1] <= alloc_ptr_q[CTX_W-1:0];
    end
    if (alloc_q[1]) begin
      alloc_tag_q[2] <= alloc_tag_q[1];
    end
  end

  // Choose the bank of every sample time of the block
  for (genvar index = 0; index < BLOCK_LEN; index++) begin : g_sample
    logic [SEQ_W-1:0] sample_time;

    // The start is a multiple of 32, so the sample index fills its low bits
    // and no adder is needed ahead of the comparators.
    assign sample_time = {blk_s1.start[SEQ_W-1:BLOCK_LEN_W], BLOCK_LEN_W'(index)} << blk_s1.pass;

    mfrb_bank_sel u_bank_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel_enable_s0 (alloc_q[1]),
      .sel_seq_s0    (sample_time),
      .ctrl_bank_info(ctrl_all_bank_info),
      .sel_bank_s1   (sample_bank_s2[index])
    );
  end

  // Record the block index of every first block in a small RAM, read when
  // the block arrives. The next block of a beam and pass arrives long after
  // the write, so a read never meets a write to its own address.
  assign block_index = blk_s1.start[SEQ_W-1:BLOCK_LEN_W];

  mfrb_ram_1r1w #(
    .DEPTH(NUM_BEAMS << PASS_W),
    .WIDTH(EPOCH_W)
  ) u_epoch_ram (
    .clk  (clk),
    .re   (in_ctx_alloc),
    .raddr({in_ctx_blk.beam, in_ctx_blk.pass}),
    .rdata(epoch_stored_s1),
    .we   (alloc_q[1] && blk_s1.first),
    .waddr({blk_s1.beam, blk_s1.pass}),
    .wdata(block_index)
  );

  // Mark the beams and passes with a recorded epoch. One without reads as
  // block 0, as after a reset.
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_epoch_beam
    for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_epoch_pass
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          epoch_known_q[beam][pass] <= 1'b0;
        end else if (ctrl_all_clear) begin
          epoch_known_q[beam][pass] <= 1'b0;
        end else if (alloc_q[1] && blk_s1.first && (blk_s1.beam == BEAM_W'(beam)) &&
                     (blk_s1.pass == PASS_W'(pass))) begin
          epoch_known_q[beam][pass] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_ctx_alloc) begin
      epoch_known_s1 <= epoch_known_q[in_ctx_blk.beam][in_ctx_blk.pass];
    end
  end

  // Measure the distance from the block end back to the beam's last missing
  // sample
  mfrb_trial_gap u_gap (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .rw_trl_gap_valid(rw_trl_gap_valid),
    .rw_trl_gap_beam (rw_trl_gap_beam),
    .rw_trl_gap_seq  (rw_trl_gap_seq),
    .rw_trl_gap_next (rw_trl_gap_next),
    .ctx_gap_valid   (in_ctx_alloc),
    .ctx_gap_beam    (in_ctx_blk.beam),
    .ctx_gap_pass    (in_ctx_blk.pass),
    .ctx_gap_first   (in_ctx_blk.first),
    .ctx_gap_end     (block_last_seq(in_ctx_blk.start, in_ctx_blk.pass)),
    .gap_ctx_busy    (gap_busy),
    .gap_ctx_done    (gap_done),
    .gap_ctx_dist    (gap_dist),
    .gap_chk_drop    (ctx_chk_gap_drop),
    .gap_chk_restart (ctx_chk_gap_restart)
  );

  // Count blocks since the epoch, saturating. Only the low bits are
  // subtracted. The age fits when the upper bits are equal, or differ by one
  // and the low bits borrow. a - b == 1 is tested as a + ~b == 0, which holds
  // exactly when a ^ ~b equals (a | ~b) << 1, so no long carry chain is
  // needed. Block numbers of pass p wrap at 2^(EPOCH_W - p), so both tests
  // ignore the top p bits.
  assign epoch_s1 = blk_s1.first ? block_index : (epoch_known_s1 ? epoch_stored_s1 : '0);
  assign epoch_high_inv_s1 = ~epoch_s1[EPOCH_W-1:AGE_W];
  assign high_keep_s1 = {(EPOCH_W - AGE_W) {1'b1}} >> blk_s1.pass;
  assign age_low_s1 = {1'b0, block_index[AGE_W-1:0]} - {1'b0, epoch_s1[AGE_W-1:0]};
  assign high_same_s1 =
      ((block_index[EPOCH_W-1:AGE_W] ^ epoch_s1[EPOCH_W-1:AGE_W]) & high_keep_s1) == '0;
  assign high_next_s1 = (((block_index[EPOCH_W-1:AGE_W] ^ epoch_high_inv_s1) ^
                          ((block_index[EPOCH_W-1:AGE_W] | epoch_high_inv_s1) << 1)) &
                         high_keep_s1) == '0;
  assign age_s1 = (age_low_s1[AGE_W] ? high_next_s1 : high_same_s1) ? age_low_s1[AGE_W-1:0] : '1;

  // Fill a context with its age, its sample banks one cycle later and its gap
  // distance when the lookup ends, at least one cycle after the banks. The
  // context is handed to the plane fetch only then, and no row of the block
  // issues before its fetch. Lookups run one at a time and contexts are
  // allocated in order, so the lookup that ends belongs to the oldest
  // context that is not yet ready.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    always_ff @(posedge clk) begin
      if (alloc_q[1] && (alloc_tag_q[1] == CTX_W'(ctx))) begin
        age_q[ctx] <= age_s1;
        block_q[ctx] <= '{
            beam: blk_s1.beam,
            pass: blk_s1.pass,
            start: blk_s1.start,
            first: blk_s1.first,
            epoch_count: blk_s1.epoch_count,
            cfg: blk_cfg_q[blk_s1.bank],
            trial_thresh: trial_thresh_q,
            trig_thresh: trig_thresh_q,
            sample_bank: '0,
            age: '0,
            gap_dist: '0
        };
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_q[2] && (alloc_tag_q[2] == CTX_W'(ctx))) begin
        sample_bank_q[ctx] <= sample_bank_s2;
      end
      if (gap_done && (ready_ptr_q[CTX_W-1:0] == CTX_W'(ctx))) begin
        gap_dist_q[ctx] <= gap_dist;
      end
    end

    always_comb begin
      ctx_all[ctx] = block_q[ctx];
      ctx_all[ctx].sample_bank = sample_bank_q[ctx];
      ctx_all[ctx].age = age_q[ctx];
      ctx_all[ctx].gap_dist = gap_dist_q[ctx];
    end
  end

  // Hand out contexts in order and take them back in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      ready_ptr_q <= '0;
      free_ptr_q  <= '0;
    end else if (ctrl_all_clear) begin
      alloc_ptr_q <= '0;
      ready_ptr_q <= '0;
      free_ptr_q  <= '0;
    end else begin
      if (in_ctx_alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (gap_done) begin
        ready_ptr_q <= ready_ptr_q + 1'b1;
      end
      if (out_ctx_free) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
    end
  end

  assign ctx_in_room = ((alloc_ptr_q - free_ptr_q) != (CTX_W + 1)'(NUM_CTX)) && !gap_busy;
  assign ctx_in_tag = alloc_ptr_q[CTX_W-1:0];
  assign ctx_fetch_ptr = ready_ptr_q;
  assign ctx_ctrl_busy = alloc_ptr_q != free_ptr_q;

endmodule
