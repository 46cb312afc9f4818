// FDMT block scheduler

module mfrb_fdmt_sched
  import mfrb_pkg::*;
(
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic                                                   ctrl_all_halt,
  input  logic                                                   ctrl_all_clear,
  input  cfg_commit_t                                            ctrl_all_commit,
  input  bank_info_t  [NUM_BANKS-1:0]                            ctrl_all_bank_info,
  input  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0]            rw_all_ring_state,
  output logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0][SEQ_W-1:0] rd_rw_oldest,
  output logic        [NUM_BEAMS-1:0][NUM_PASSES-1:0]            rd_rw_oldest_valid,
  output logic                                                   sch_rd_valid,
  output fdmt_blk_t                                              sch_rd_blk,
  input  logic                                                   rd_sch_ready,
  input  logic                                                   rd_sch_read_done,
  input  logic        [   BEAM_W-1:0]                            rd_sch_read_beam,
  input  logic        [   PASS_W-1:0]                            rd_sch_read_pass,
  input  logic                                                   off_sch_done_valid,
  input  fdmt_blk_t                                              off_sch_done_blk,
  output logic                                                   fdmt_ctrl_block_start,
  output logic                                                   fdmt_ctrl_block_done,
  output fdmt_blk_t                                              fdmt_ctrl_block,
  output logic                                                   fdmt_clu_issue,
  output logic        [   BEAM_W-1:0]                            fdmt_clu_issue_beam,
  output logic                                                   fdmt_ctrl_oldest_valid,
  output logic        [    SEQ_W-1:0]                            fdmt_ctrl_oldest_seq,
  output logic                                                   sch_ctrl_idle
);

  localparam int unsigned OVERLAP = mfrb_fdmt_tab_pkg::INPUT_OVERLAP;
  localparam int unsigned SLOT_PASSES = 1 << PASS_W;
  localparam int unsigned NUM_SLOTS = NUM_BEAMS * SLOT_PASSES;
  localparam int unsigned SLOT_W = BEAM_W + PASS_W;
  localparam int unsigned BLK_W = BLOCK_NUM_W;
  localparam logic [BLOCK_LEN_W-1:0] OLDEST_LOW = BLOCK_LEN_W'(BLOCK_LEN - OVERLAP);
  localparam logic [BEAM_W-1:0] LAST_BEAM = BEAM_W'(NUM_BEAMS - 1);
  localparam logic [PASS_W-1:0] LAST_PASS = PASS_W'(NUM_PASSES - 1);
  localparam int unsigned KEY_W = 8;
  localparam int unsigned RESTART_W = 2;

  // Test that a - b modulo 2^(BLK_W-pass) lies between 1 and half the range
  // less one, as the sign and zero tests of block_diff do. The zero test
  // compares a with b, so that it runs beside the subtract and not after it.
  function automatic logic block_ahead(input logic [BLK_W-1:0] a, input logic [BLK_W-1:0] b,
                                       input logic [PASS_W-1:0] pass);
    logic [BLK_W-1:0] diff;

    diff = a - b;
    case (pass)
      2'd0: return !diff[BLK_W-1] && (a != b);
      2'd1: return !diff[BLK_W-2] && (a[BLK_W-2:0] != b[BLK_W-2:0]);
      default: return !diff[BLK_W-3] && (a[BLK_W-3:0] != b[BLK_W-3:0]);
    endcase
  endfunction

  if (OVERLAP < 1 || OVERLAP > BLOCK_LEN) begin : g_overlap_check
    $error("mfrb_fdmt_sched needs an input overlap of 1 to BLOCK_LEN samples");
  end

  // Per beam and pass state
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                active_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                generation_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0][    BLK_W-1:0] next_block_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                first_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                in_flight_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                reading_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                ready_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                restart;
  logic                                                     restart_any;
  logic      [NUM_BEAMS-1:0]                                beam_restart;
  logic      [NUM_BEAMS-1:0]                                beam_restart_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0][RESTART_W-1:0] restarts_q;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0][    KEY_W-1:0] end_key;
  logic      [NUM_BEAMS-1:0][NUM_PASSES-1:0]                head_q;
  logic      [NUM_BEAMS-1:0]                                beam_open_q;
  logic                                                     scan_first;
  logic                                                     sweep_dirty_q;
  logic                                                     sa_dirty_q;
  logic                                                     sb_dirty_q;

  // Configuration banks
  logic      [NUM_BANKS-1:0][NUM_PASSES-1:0]                bank_pass_en_q;

  // Pick stage
  logic      [NUM_SLOTS-1:0]                                slot_ready;
  logic      [NUM_SLOTS-1:0]                                slot_restart;
  logic      [NUM_SLOTS-1:0]                                slot_above;
  logic                                                     busy;
  logic                                                     settle_q;
  logic                                                     pick;
  logic      [   SLOT_W-1:0]                                pick_slot;
  logic      [   SLOT_W-1:0]                                rr_last_q;

  // Mux stage
  logic                                                     s1_valid_q;
  logic      [   SLOT_W-1:0]                                s1_slot_q;
  logic      [   BEAM_W-1:0]                                s1_beam;
  logic      [   PASS_W-1:0]                                s1_pass;
  logic                                                     s1_kill;

  // Check stage
  logic                                                     s2_valid_q;
  logic      [   SLOT_W-1:0]                                s2_slot_q;
  logic      [    BLK_W-1:0]                                s2_block_q;
  logic      [    BLK_W-1:0]                                s2_durable_q;
  logic                                                     s2_first_q;
  logic                                                     s2_free_q;
  logic                                                     s2_kill;
  logic                                                     s2_ready;
  logic      [    SEQ_W-1:0]                                s2_start;
  logic      [    SEQ_W-1:0]                                s2_full_seq;

  // Resolve stage
  logic                                                     s3_valid_q;
  logic      [   SLOT_W-1:0]                                s3_slot_q;
  logic      [    BLK_W-1:0]                                s3_block_q;
  logic      [    BLK_W-1:0]                                s3_next_q;
  logic                                                     s3_first_q;
  logic                                                     s3_ready_q;
  logic      [   BANK_W-1:0]                                s3_bank;
  logic      [   PASS_W-1:0]                                s3_pass;
  logic                                                     s3_enabled;
  logic                                                     s3_base;
  logic                                                     s3_go;
  logic                                                     s3_hold;
  logic                                                     s3_issue;
  logic                                                     s3_skip;
  logic                                                     skip_unused;
  fdmt_blk_t                                                s3_blk;

  // Hand-off to the reader
  logic                                                     out_valid_q;
  fdmt_blk_t                                                out_blk_q;

  // Oldest full-rate sample scan
  logic      [   BEAM_W-1:0]                                scan_beam_q;
  logic      [   PASS_W-1:0]                                scan_pass_q;
  logic                                                     scan_wrap;
  logic                                                     sa_valid_q;
  logic                                                     sa_last_q;
  logic                                                     sa_active_q;
  logic      [   PASS_W-1:0]                                sa_pass_q;
  logic      [    BLK_W-1:0]                                sa_block_q;
  logic                                                     sb_valid_q;
  logic                                                     sb_last_q;
  logic                                                     sb_active_q;
  logic      [    SEQ_W-1:0]                                sb_seq_q;
  logic                                                     sc_found_q;
  logic      [    SEQ_W-1:0]                                sc_min_q;
  logic                                                     sb_older;

  logic                                                     any_in_flight;

  // Keep the pass enables of every committed set
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic load;

    assign load = ctrl_all_commit.valid && (ctrl_all_commit.bank == BANK_W'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_pass_en_q[bank] <= '0;
      end else if (load) begin
        bank_pass_en_q[bank] <= ctrl_all_commit.set.pass_en;
      end
    end
  end

  // Track every beam and pass
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
      localparam logic [SLOT_W-1:0] SLOT = {BEAM_W'(beam), PASS_W'(pass)};
      localparam logic [PASS_W-1:0] PASS = PASS_W'(pass);

      ring_state_t             ring;
      logic                    stop;
      logic                    take;
      logic                    issue;
      logic                    skip;
      logic                    read_done;
      logic                    done;
      logic        [BLK_W-1:0] durable_block;
      logic                    durable_ahead;
      logic        [BLK_W-1:0] oldest_block;
      logic                    ring_unused;

      assign ring = rw_all_ring_state[beam][pass];
      assign ring_unused = (|ring.valid_from) || (|ring.durable[BLOCK_LEN_W-1:0]);

      // Detect a start or a new epoch. The tracker toggles the generation at
      // every resynchronization and changes the epoch only then, so the
      // generation alone marks a new epoch and no epoch compare is needed.
      assign restart[beam][pass] = ring.started &&
                                   (!active_q[beam][pass] ||
                                    (ring.generation != generation_q[beam][pass]));
      assign stop = !ring.started && active_q[beam][pass];

      // Decode the events of this entry. The restart of its own beam is
      // taken here rather than through the stage-3 slot select, to keep the
      // ring state ports off the select.
      assign take = s3_base && (s3_slot_q == SLOT) && !slot_restart[SLOT];
      assign issue = take && s3_enabled && !off_sch_done_valid;
      assign skip = take && !s3_enabled;
      assign read_done = rd_sch_read_done && (rd_sch_read_beam == BEAM_W'(beam)) &&
                         (rd_sch_read_pass == PASS_W'(pass));
      assign done = off_sch_done_valid && (off_sch_done_blk.beam == BEAM_W'(beam)) &&
                    (off_sch_done_blk.pass == PASS_W'(pass));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q[beam][pass] <= 1'b0;
          generation_q[beam][pass] <= 1'b0;
        end else if (ctrl_all_clear) begin
          active_q[beam][pass] <= 1'b0;
          generation_q[beam][pass] <= 1'b0;
        end else if (restart[beam][pass] || stop) begin
          active_q[beam][pass] <= ring.started;
          generation_q[beam][pass] <= ring.generation;
        end
      end

      // Count the restarts, which reach the passes of a beam one by one
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          restarts_q[beam][pass] <= '0;
        end else if (ctrl_all_clear) begin
          restarts_q[beam][pass] <= '0;
        end else if (restart[beam][pass]) begin
          restarts_q[beam][pass] <= restarts_q[beam][pass] + 1'b1;
        end
      end

      // Start at the block that holds the epoch sample. An issue or skip
      // takes the successor from stage 3, which holds this entry's next
      // block, so that no increment sits behind the late issue strobe.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_block_q[beam][pass] <= '0;
          first_q[beam][pass] <= 1'b0;
        end else if (ctrl_all_clear) begin
          next_block_q[beam][pass] <= '0;
          first_q[beam][pass] <= 1'b0;
        end else if (restart[beam][pass]) begin
          next_block_q[beam][pass] <= ring.epoch[SEQ_W-1:BLOCK_LEN_W];
          first_q[beam][pass] <= 1'b1;
        end else if (issue || skip) begin
          next_block_q[beam][pass] <= s3_next_q;
          first_q[beam][pass] <= skip;
        end
      end

      // A block in flight from an older epoch still finishes before the next
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_flight_q[beam][pass] <= 1'b0;
        end else if (ctrl_all_clear) begin
          in_flight_q[beam][pass] <= 1'b0;
        end else if (issue || done) begin
          in_flight_q[beam][pass] <= issue;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reading_q[beam][pass] <= 1'b0;
        end else if (ctrl_all_clear) begin
          reading_q[beam][pass] <= 1'b0;
        end else if (restart[beam][pass] || issue || read_done) begin
          reading_q[beam][pass] <= issue && !restart[beam][pass];
        end
      end

      // Mark the entry ready once its block is durable
      assign durable_block = ring.durable[SEQ_W-1:BLOCK_LEN_W];
      assign durable_ahead = block_ahead(durable_block, next_block_q[beam][pass], PASS);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready_q[beam][pass] <= 1'b0;
        end else begin
          ready_q[beam][pass] <= active_q[beam][pass] && !restart[beam][pass] &&
                                 !in_flight_q[beam][pass] && durable_ahead;
        end
      end

      // Publish the oldest sample the reader still needs
      assign oldest_block = block_wrap(
          next_block_q[beam][pass] - BLK_W'(1) - BLK_W'(reading_q[beam][pass]), PASS
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_rw_oldest[beam][pass] <= '0;
          rd_rw_oldest_valid[beam][pass] <= 1'b0;
        end else begin
          rd_rw_oldest[beam][pass] <= {oldest_block, OLDEST_LOW};
          rd_rw_oldest_valid[beam][pass] <= active_q[beam][pass] && !ctrl_all_clear;
        end
      end

      // End of the next block in units of BLOCK_LEN full-rate samples, plus one
      assign end_key[beam][pass] = KEY_W'((next_block_q[beam][pass] + 1'b1) << pass);

      assign slot_ready[SLOT] = ready_q[beam][pass] && head_q[beam][pass] && beam_open_q[beam];
      assign slot_restart[SLOT] = beam_restart[beam] || beam_restart_q[beam];
    end

    // Find the pass whose next block has the smallest key. The next blocks of
    // one beam always end within 4 * BLOCK_LEN full-rate samples of each
    // other, so a signed compare of KEY_W low bits is exact.
    assign beam_restart[beam] = |restart[beam];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[beam] <= '0;
        beam_open_q[beam] <= 1'b0;
        beam_restart_q[beam] <= 1'b0;
      end else begin
        for (int pass = 0; pass < NUM_PASSES; pass++) begin
          logic lowest;

          lowest = active_q[beam][pass];
          for (int other = 0; other < NUM_PASSES; other++) begin
            logic [KEY_W-1:0] distance;

            distance = end_key[beam][pass] - end_key[beam][other];
            if (other < pass) begin
              lowest = lowest && (!active_q[beam][other] || distance[KEY_W-1]);
            end else if (other > pass) begin
              lowest = lowest && (!active_q[beam][other] || distance[KEY_W-1] || (distance == '0));
            end
          end
          head_q[beam][pass] <= lowest;
        end
        beam_open_q[beam] <= !beam_restart[beam] && (restarts_q[beam] == {NUM_PASSES{restarts_q[beam][0]}});
        beam_restart_q[beam] <= beam_restart[beam];
      end
    end

    for (genvar pass = NUM_PASSES; pass < SLOT_PASSES; pass++) begin : g_spare
      assign slot_ready[{BEAM_W'(beam), PASS_W'(pass)}]   = 1'b0;
      assign slot_restart[{BEAM_W'(beam), PASS_W'(pass)}] = 1'b0;
    end
  end

  // Count the epochs of every beam as its pass-0 ring starts them
  logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] epoch_count_q;
  logic [EPOCH_COUNT_W-1:0] s2_epoch_count_q;
  logic [EPOCH_COUNT_W-1:0] s3_epoch_count_q;

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_epoch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_count_q[beam] <= '0;
      end else if (ctrl_all_clear) begin
        epoch_count_q[beam] <= '0;
      end else if (restart[beam][0]) begin
        epoch_count_q[beam] <= epoch_count_q[beam] + 1'b1;
      end
    end
  end

  // Carry the count with the block. A restart of the beam drops a block in
  // the issue stages, so the count cannot change under it.
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_epoch_count_q <= epoch_count_q[s1_beam];
    end
    if (s2_valid_q) begin
      s3_epoch_count_q <= s2_epoch_count_q;
    end
  end

  // Take one block at a time through the issue stages. Wait one more cycle
  // after a block leaves stage 3, so that the ready and head flags of its
  // beam see the new next block before the following pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= s3_valid_q;
    end
  end

  assign busy = s1_valid_q || s2_valid_q || s3_valid_q || settle_q || out_valid_q;
  assign pick = !busy && !ctrl_all_halt && !ctrl_all_clear && (|slot_ready);

  // Pick round robin, starting after the last grant
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_above[slot] = SLOT_W'(slot) > rr_last_q;
    end
  end

  always_comb begin
    logic found_above;
    logic [SLOT_W-1:0] slot_any;
    logic [SLOT_W-1:0] slot_high;

    found_above = 1'b0;
    slot_any = '0;
    slot_high = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_ready[slot]) begin
        slot_any = SLOT_W'(slot);
      end
      if (slot_ready[slot] && slot_above[slot]) begin
        slot_high   = SLOT_W'(slot);
        found_above = 1'b1;
      end
    end
    pick_slot = found_above ? slot_high : slot_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q <= '0;
    end else if (ctrl_all_clear) begin
      rr_last_q <= '0;
    end else if (pick) begin
      rr_last_q <= pick_slot;
    end
  end

  // Stage 1: read the entry
  assign s1_beam = s1_slot_q[SLOT_W-1:PASS_W];
  assign s1_pass = s1_slot_q[PASS_W-1:0];
  assign s1_kill = slot_restart[s1_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= '0;
    end else if (ctrl_all_clear) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pick;
      if (pick) begin
        s1_slot_q <= pick_slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_slot_q <= '0;
      s2_block_q <= '0;
      s2_durable_q <= '0;
      s2_first_q <= 1'b0;
      s2_free_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_kill;
      if (s1_valid_q) begin
        s2_slot_q <= s1_slot_q;
        s2_block_q <= next_block_q[s1_beam][s1_pass];
        s2_durable_q <= rw_all_ring_state[s1_beam][s1_pass].durable[SEQ_W-1:BLOCK_LEN_W];
        s2_first_q <= first_q[s1_beam][s1_pass];
        s2_free_q <= active_q[s1_beam][s1_pass] && !in_flight_q[s1_beam][s1_pass];
      end
    end
  end

  // Stage 2: check durability again and look up the bank
  assign s2_kill = slot_restart[s2_slot_q];

  assign s2_ready = s2_free_q && block_ahead(s2_durable_q, s2_block_q, s2_slot_q[PASS_W-1:0]);

  assign s2_start = {s2_block_q, BLOCK_LEN_W'(0)};
  assign s2_full_seq = s2_start << s2_slot_q[PASS_W-1:0];

  mfrb_bank_sel u_bank_sel (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_enable_s0 (s2_valid_q),
    .sel_seq_s0    (s2_full_seq),
    .ctrl_bank_info(ctrl_all_bank_info),
    .sel_bank_s1   (s3_bank)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_slot_q  <= '0;
      s3_block_q <= '0;
      s3_next_q  <= '0;
      s3_first_q <= 1'b0;
      s3_ready_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s3_valid_q <= 1'b0;
    end else if (s2_valid_q) begin
      s3_valid_q <= !s2_kill;
      s3_slot_q  <= s2_slot_q;
      s3_block_q <= s2_block_q;
      s3_next_q  <= block_wrap(s2_block_q + 1'b1, s2_slot_q[PASS_W-1:0]);
      s3_first_q <= s2_first_q;
      s3_ready_q <= s2_ready;
    end else if (!s3_hold) begin
      s3_valid_q <= 1'b0;
    end
  end

  // Stage 3: issue, skip a disabled pass, or drop
  assign s3_pass = s3_slot_q[PASS_W-1:0];
  assign s3_enabled = bank_pass_en_q[s3_bank][s3_pass];
  assign s3_base = s3_valid_q && s3_ready_q && !ctrl_all_halt;
  assign s3_go = s3_base && !slot_restart[s3_slot_q];

  // Wait a cycle when a completion takes the shared block report
  assign s3_hold = s3_go && s3_enabled && off_sch_done_valid;
  assign s3_issue = s3_go && s3_enabled && !off_sch_done_valid;
  assign s3_skip = s3_go && !s3_enabled;

  // Only the bound checker reads the skip strobe, because each entry decodes
  // its own issue and skip
  assign skip_unused = s3_skip;

  assign s3_blk.beam = s3_slot_q[SLOT_W-1:PASS_W];
  assign s3_blk.pass = s3_pass;
  assign s3_blk.start = {s3_block_q, BLOCK_LEN_W'(0)};
  assign s3_blk.first = s3_first_q;
  assign s3_blk.epoch_count = s3_epoch_count_q;
  assign s3_blk.bank = s3_bank;

  // Hold the block for the reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      out_valid_q <= 1'b0;
    end else if (s3_issue || rd_sch_ready) begin
      out_valid_q <= s3_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_blk_q <= '0;
    end else if (s3_issue) begin
      out_blk_q <= s3_blk;
    end
  end

  assign sch_rd_valid = out_valid_q;
  assign sch_rd_blk   = out_blk_q;

  // Report block starts and completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdmt_ctrl_block_start <= 1'b0;
      fdmt_ctrl_block_done <= 1'b0;
      fdmt_ctrl_block <= '0;
    end else begin
      fdmt_ctrl_block_start <= s3_issue;
      fdmt_ctrl_block_done  <= off_sch_done_valid;
      if (off_sch_done_valid) begin
        fdmt_ctrl_block <= off_sch_done_blk;
      end else if (s3_issue) begin
        fdmt_ctrl_block <= s3_blk;
      end
    end
  end

  // Tell clustering the beam of every issued block. A skipped block has no
  // rows and never reaches clustering, so it is left out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdmt_clu_issue <= 1'b0;
      fdmt_clu_issue_beam <= '0;
    end else begin
      fdmt_clu_issue <= s3_issue;
      if (s3_issue) begin
        fdmt_clu_issue_beam <= s3_blk.beam;
      end
    end
  end

  // Scan the entries for the oldest full-rate sample
  assign scan_wrap   = (scan_pass_q == LAST_PASS);
  assign scan_first  = (scan_beam_q == '0) && (scan_pass_q == '0);
  assign restart_any = |restart;

  // A start or a new epoch during a sweep can hide an older block, so such a
  // sweep publishes no oldest sample rather than one that is too new.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_dirty_q <= 1'b1;
      sa_dirty_q <= 1'b1;
      sb_dirty_q <= 1'b1;
    end else begin
      sweep_dirty_q <= scan_first ? restart_any : (sweep_dirty_q || restart_any);
      sa_dirty_q <= (scan_first ? 1'b0 : sweep_dirty_q) || restart_any || ctrl_all_clear;
      sb_dirty_q <= sa_dirty_q || restart_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_beam_q <= '0;
      scan_pass_q <= '0;
    end else if (ctrl_all_clear) begin
      scan_beam_q <= '0;
      scan_pass_q <= '0;
    end else begin
      scan_pass_q <= scan_wrap ? '0 : scan_pass_q + 1'b1;
      if (scan_wrap) begin
        scan_beam_q <= (scan_beam_q == LAST_BEAM) ? '0 : scan_beam_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_valid_q  <= 1'b0;
      sa_last_q   <= 1'b0;
      sa_active_q <= 1'b0;
      sa_pass_q   <= '0;
      sa_block_q  <= '0;
    end else if (ctrl_all_clear) begin
      sa_valid_q <= 1'b0;
      sa_last_q  <= 1'b0;
    end else begin
      sa_valid_q <= 1'b1;
      sa_last_q <= scan_wrap && (scan_beam_q == LAST_BEAM);
      sa_active_q <= active_q[scan_beam_q][scan_pass_q];
      sa_pass_q <= scan_pass_q;
      sa_block_q <= next_block_q[scan_beam_q][scan_pass_q] -
                    BLK_W'(in_flight_q[scan_beam_q][scan_pass_q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= 1'b0;
      sb_last_q <= 1'b0;
      sb_active_q <= 1'b0;
      sb_seq_q <= '0;
    end else if (ctrl_all_clear) begin
      sb_valid_q <= 1'b0;
      sb_last_q  <= 1'b0;
    end else begin
      sb_valid_q <= sa_valid_q;
      sb_last_q <= sa_last_q;
      sb_active_q <= sa_active_q && sa_valid_q;
      sb_seq_q <= {sa_block_q, BLOCK_LEN_W'(0)} << sa_pass_q;
    end
  end

  // Compare as signed distances, as sequence numbers wrap
  always_comb begin
    logic [SEQ_W-1:0] distance;

    distance = sb_seq_q - sc_min_q;
    sb_older = sb_active_q && (!sc_found_q || distance[SEQ_W-1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_found_q <= 1'b0;
      sc_min_q <= '0;
      fdmt_ctrl_oldest_valid <= 1'b0;
      fdmt_ctrl_oldest_seq <= '0;
    end else if (ctrl_all_clear) begin
      sc_found_q <= 1'b0;
      sc_min_q <= '0;
      fdmt_ctrl_oldest_valid <= 1'b0;
      fdmt_ctrl_oldest_seq <= '0;
    end else if (sb_valid_q) begin
      if (sb_last_q) begin
        sc_found_q <= 1'b0;
        fdmt_ctrl_oldest_valid <= (sc_found_q || sb_active_q) && !sb_dirty_q && !restart_any;
        fdmt_ctrl_oldest_seq <= sb_older ? sb_seq_q : sc_min_q;
      end else if (sb_older) begin
        sc_found_q <= 1'b1;
        sc_min_q   <= sb_seq_q;
      end
    end
  end

  // Report idle, and under halt as soon as no block is being picked. A block
  // waiting for the reader under halt has started no memory work.
  assign any_in_flight = |in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctrl_idle <= 1'b0;
    end else begin
      sch_ctrl_idle <= !s1_valid_q && !s2_valid_q && !s3_valid_q &&
                       (ctrl_all_halt || (!out_valid_q && !any_in_flight && !(|ready_q)));
    end
  end

endmodule
