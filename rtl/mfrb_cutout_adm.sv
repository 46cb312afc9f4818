// Cut-out admission

module mfrb_cutout_adm
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    ctrl_all_clear,
  input  logic         [  SLOTS_W-1:0]            ctrl_adm_slots,
  input  logic         [   SLOT_W-1:0]            ctrl_adm_release,
  input  logic         [NUM_BEAMS-1:0][SEQ_W-1:0] ring_adm_epoch,
  input  logic         [NUM_BEAMS-1:0]            ring_adm_generation,
  input  logic                                    cq_adm_valid,
  input  cq_adm_req_t                             cq_adm_req,
  input  logic                                    cq_adm_beam_clear,
  input  logic         [   BEAM_W-1:0]            cq_adm_clear_beam,
  output logic                                    adm_cq_valid,
  output rec_trigger_t                            adm_cq_trigger,
  output logic                                    adm_queue_push,
  output cut_entry_t                              adm_queue_entry,
  output logic                                    adm_ctrl_refused,
  output logic         [   SLOT_W-1:0]            adm_ctrl_fill,
  output logic                                    adm_busy
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned D = NUM_DELAYS;
  localparam int unsigned COST_LOG2 = $clog2(NUM_CHANNELS * NUM_BEAMS);
  localparam int unsigned BYTES_LOG2 = $clog2(CUT_BYTES);
  localparam int unsigned COST_SHIFT = BYTES_LOG2 - COST_LOG2;
  localparam logic [CUT_LEN_W-1:0] COST_ROUND = CUT_LEN_W'((1 << COST_SHIFT) - 1);
  localparam logic [SEQ_W-1:0] TIME_ROOM = SEQ_W'(HIST_DEPTH - CUT_LAG);
  localparam logic [CUT_LEN_W-1:0] LEN_MARGIN = CUT_LEN_W'(2 * CUT_MARGIN);
  localparam logic [CUT_LEN_W-1:0] FIRST_MARGIN = CUT_LEN_W'(CUT_MARGIN);

  // The cost is a shift only because the bytes of a period are a power of two
  if ((1 << COST_LOG2) != NUM_CHANNELS * NUM_BEAMS || COST_LOG2 > BYTES_LOG2) begin : g_cost_check
    $error("cut-out cost needs NUM_CHANNELS * NUM_BEAMS a power of two up to CUT_BYTES");
  end

  typedef struct packed {
    logic                 valid;
    cq_adm_req_t          req;
    logic                 clear;
    logic [BEAM_W-1:0]    clear_beam;
    logic [PASS_W-1:0]    pass;
    logic [CUT_LEN_W-1:0] sweep;
    logic [CUT_LEN_W-1:0] box;
    logic [SEQ_W-1:0]     after_end;
    logic [CUT_LEN_W-1:0] reach;
    logic [CUT_LEN_W-1:0] len;
    logic [SEQ_W-1:0]     first;
    logic [CUT_LEN_W-1:0] cost;
    logic [SEQ_W-1:0]     finish_end;
    logic [SEQ_W-1:0]     limit;
    logic [SEQ_W-1:0]     limit_cost;
    logic                 in_time_end;
    logic                 finish_valid;
    logic [SEQ_W-1:0]     finish_prior;
    logic [SEQ_W-1:0]     epoch;
    logic                 stale;
  } adm_stage_t;

  adm_stage_t                              stage_d           [1:STAGES];
  adm_stage_t                              stage_q           [1:STAGES];
  adm_stage_t                              stage_data_q      [1:STAGES];
  logic                                    stage_valid_q     [1:STAGES];
  logic                                    stage_clear_q     [1:STAGES];
  logic         [   BEAM_W-1:0]            beam5;
  logic         [   BEAM_W-1:0]            beam6;
  logic         [     DM_W-1:0]            trial;
  logic                                    prior_later;
  logic                                    in_time_prior;
  logic         [    SEQ_W-1:0]            finish_from_prior;
  logic                                    in_time;
  logic         [    SEQ_W-1:0]            finish;
  logic         [   SLOT_W-1:0]            outstanding;
  logic                                    slot_free;
  logic                                    admit;
  logic                                    decide;
  logic         [  SLOTS_W-1:0]            slot_step;
  logic                                    admit_hit5;
  logic                                    clear_hit5;
  logic                                    pending_hit5;
  logic                                    clear_hit6;
  rec_trigger_t                            trigger_d;
  cut_entry_t                              entry_d;

  logic         [NUM_BEAMS-1:0]            finish_valid_q;
  logic         [NUM_BEAMS-1:0][SEQ_W-1:0] finish_q;
  logic         [   SLOT_W-1:0]            fill_q;
  logic         [   SLOT_W-1:0]            slot_ptr_q;
  logic         [  SLOTS_W-1:0]            slots_q;
  logic         [   SLOT_W-1:0]            release_q;
  logic                                    pending_q;
  logic         [   BEAM_W-1:0]            pending_beam_q;
  logic         [    SEQ_W-1:0]            pending_finish_q;
  logic                                    out_valid_q;
  rec_trigger_t                            out_trigger_q;
  logic                                    push_q;
  cut_entry_t                              entry_q;
  logic                                    refused_q;

  // Stage 1: take the request
  always_comb begin
    stage_d[1] = '0;
    stage_d[1].valid = cq_adm_valid;
    stage_d[1].req = cq_adm_req;
    stage_d[1].clear = cq_adm_beam_clear;
    stage_d[1].clear_beam = cq_adm_clear_beam;
  end

  // Stage 2: pass, sweep and boxcar of the trial
  assign trial = stage_q[1].req.req.dm;

  always_comb begin
    stage_d[2] = stage_q[1];
    if (trial < DM_W'(D)) begin
      stage_d[2].pass  = PASS_W'(0);
      stage_d[2].sweep = CUT_LEN_W'(trial);
    end else if (trial < DM_W'(3 * D / 2)) begin
      stage_d[2].pass  = PASS_W'(1);
      stage_d[2].sweep = CUT_LEN_W'({trial, 1'b0}) - CUT_LEN_W'(D);
    end else begin
      stage_d[2].pass  = PASS_W'(2);
      stage_d[2].sweep = CUT_LEN_W'({trial, 2'b00}) - CUT_LEN_W'(4 * D);
    end
    stage_d[2].box = CUT_LEN_W'(box_len(stage_q[1].req.req.width));
    stage_d[2].after_end = stage_q[1].req.block_end + 1'b1;
  end

  // Stage 3: span length and reach back from the peak
  always_comb begin
    stage_d[3] = stage_q[2];
    stage_d[3].box = stage_q[2].box << stage_q[2].pass;
    stage_d[3].reach = stage_q[2].sweep + (stage_q[2].box << stage_q[2].pass);
    stage_d[3].len = stage_q[2].sweep + (stage_q[2].box << stage_q[2].pass) +
                     (CUT_LEN_W'(1) << stage_q[2].pass) + LEN_MARGIN;
  end

  // Stage 4: first sample and cost in periods
  always_comb begin
    stage_d[4] = stage_q[3];
    stage_d[4].first = stage_q[3].req.req.peak_seq - SEQ_W'(stage_q[3].reach) -
                       SEQ_W'(FIRST_MARGIN);
    stage_d[4].cost = (stage_q[3].len + COST_ROUND) >> COST_SHIFT;
  end

  // Stage 5: finish from the block end and the time limit
  always_comb begin
    stage_d[5] = stage_q[4];
    stage_d[5].finish_end = stage_q[4].after_end + SEQ_W'(stage_q[4].cost);
    stage_d[5].limit = stage_q[4].first + TIME_ROOM;
  end

  // Count the epochs of every beam as the scheduler does. The generation
  // toggles once at every start and resynchronization. The count includes the
  // toggle of this cycle, so it agrees with the epoch read beside it.
  logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] epoch_count;
  logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] epoch_count_q;
  logic [NUM_BEAMS-1:0] generation_q;
  logic [NUM_BEAMS-1:0] moved;

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_epoch
    assign moved[beam] = ring_adm_generation[beam] != generation_q[beam];
    assign epoch_count[beam] = epoch_count_q[beam] + EPOCH_COUNT_W'(moved[beam]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        generation_q[beam]  <= 1'b0;
        epoch_count_q[beam] <= '0;
      end else if (ctrl_all_clear) begin
        generation_q[beam]  <= 1'b0;
        epoch_count_q[beam] <= '0;
      end else if (moved[beam]) begin
        generation_q[beam]  <= ring_adm_generation[beam];
        epoch_count_q[beam] <= epoch_count[beam];
      end
    end
  end

  // Stage 6: read the beam's finish time and epoch
  // A finish time reaches its beam's register two cycles after the decision, so a
  // record of the same beam takes it from the decision or from the pending write.
  assign beam5 = stage_q[5].req.req.beam;
  assign beam6 = stage_q[6].req.req.beam;
  assign admit_hit5 = admit && (beam6 == beam5);
  assign clear_hit5 = stage_q[6].clear && (stage_q[6].clear_beam == beam5);
  assign pending_hit5 = pending_q && (pending_beam_q == beam5);

  always_comb begin
    stage_d[6] = stage_q[5];
    stage_d[6].limit_cost = stage_q[5].limit - SEQ_W'(stage_q[5].cost);
    stage_d[6].in_time_end = $signed(stage_q[5].limit - stage_q[5].finish_end) >= 0;
    stage_d[6].epoch = ring_adm_epoch[beam5];
    stage_d[6].stale = stage_q[5].req.req.old_epoch ||
                       (epoch_count[beam5] != stage_q[5].req.req.epoch_count);
    if (clear_hit5) begin
      stage_d[6].finish_valid = 1'b0;
      stage_d[6].finish_prior = '0;
    end else if (admit_hit5) begin
      stage_d[6].finish_valid = 1'b1;
      stage_d[6].finish_prior = finish;
    end else if (pending_hit5) begin
      stage_d[6].finish_valid = 1'b1;
      stage_d[6].finish_prior = pending_finish_q;
    end else begin
      stage_d[6].finish_valid = finish_valid_q[beam5];
      stage_d[6].finish_prior = finish_q[beam5];
    end
  end

  // Advance the stages
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    logic load;

    assign load = stage_d[stage].valid || stage_d[stage].clear;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[stage] <= 1'b0;
        stage_clear_q[stage] <= 1'b0;
      end else if (load || stage_valid_q[stage] || stage_clear_q[stage] || ctrl_all_clear) begin
        stage_valid_q[stage] <= stage_d[stage].valid && !ctrl_all_clear;
        stage_clear_q[stage] <= stage_d[stage].clear && !ctrl_all_clear;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        stage_data_q[stage] <= stage_d[stage];
      end
    end

    always_comb begin
      stage_q[stage] = stage_data_q[stage];
      stage_q[stage].valid = stage_valid_q[stage];
      stage_q[stage].clear = stage_clear_q[stage];
    end
  end

  // Decide: the time rule first, then the slot rule
  assign prior_later = stage_q[6].finish_valid && ($signed(
      stage_q[6].finish_prior - stage_q[6].after_end
  ) > 0);
  assign in_time_prior = $signed(stage_q[6].limit_cost - stage_q[6].finish_prior) >= 0;
  assign finish_from_prior = stage_q[6].finish_prior + SEQ_W'(stage_q[6].cost);
  assign in_time = prior_later ? in_time_prior : stage_q[6].in_time_end;
  assign finish = prior_later ? finish_from_prior : stage_q[6].finish_end;

  assign outstanding = fill_q - release_q;
  assign slot_free = SLOTS_W'(outstanding) < slots_q;
  assign decide = stage_q[6].valid;
  assign admit = decide && in_time && slot_free && !ctrl_all_clear;

  // Hold the admitted finish time for one cycle
  // This keeps the slot compare off the enables of every beam's finish time. A beam
  // clear in the deciding record wins over its own admission.
  assign clear_hit6 = stage_q[6].clear && (stage_q[6].clear_beam == beam6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (admit || pending_q) begin
      pending_q <= admit && !clear_hit6;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      pending_beam_q   <= beam6;
      pending_finish_q <= finish;
    end
  end

  // Keep each beam's finish time, then apply a beam clear
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic write_hit;
    logic clear_hit;

    assign write_hit = pending_q && (pending_beam_q == BEAM_W'(beam));
    assign clear_hit = stage_q[6].clear && (stage_q[6].clear_beam == BEAM_W'(beam));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finish_valid_q[beam] <= 1'b0;
      end else if (ctrl_all_clear || write_hit || clear_hit) begin
        finish_valid_q[beam] <= !ctrl_all_clear && !clear_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (write_hit) begin
        finish_q[beam] <= pending_finish_q;
      end
    end
  end

  // Register the release count
  // The register file passes a CUTOUT_RELEASE write on in its access cycle, so
  // this copy changes at the end of the access and a released slot is free
  // from the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (release_q != ctrl_adm_release) begin
      release_q <= ctrl_adm_release;
    end
  end

  // Take a slot from the ring
  // The ring pointer restarts at 0 when the slot count changes, so a slot
  // index always lies below the count.
  assign slot_step = SLOTS_W'(slot_ptr_q) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (admit) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ptr_q <= '0;
      slots_q    <= '0;
    end else if (admit || (slots_q != ctrl_adm_slots)) begin
      slots_q <= ctrl_adm_slots;
      if (slots_q != ctrl_adm_slots) begin
        slot_ptr_q <= '0;
      end else begin
        slot_ptr_q <= (slot_step >= slots_q) ? '0 : SLOT_W'(slot_step);
      end
    end
  end

  // Build the trigger record and the queue entry
  always_comb begin
    trigger_d = '0;
    trigger_d.head.kind = REC_TRIGGER;
    trigger_d.head.beam = 8'(stage_q[6].req.req.beam);
    trigger_d.head.seq = stage_q[6].req.req.peak_seq;
    trigger_d.dm = stage_q[6].req.req.dm;
    trigger_d.width = stage_q[6].req.req.width;
    trigger_d.snr = stage_q[6].req.req.snr;
    trigger_d.flags[TRIG_FLAG_ADMITTED] = admit;
    trigger_d.flags[TRIG_FLAG_LATE] = !in_time;
    trigger_d.flags[TRIG_FLAG_NO_SLOT] = in_time && !slot_free;
    trigger_d.slot = admit ? slot_ptr_q : '0;
    trigger_d.span_start = stage_q[6].first;
    trigger_d.span_len = stage_q[6].len;

    entry_d.beam = stage_q[6].req.req.beam;
    entry_d.first = stage_q[6].first;
    entry_d.len = stage_q[6].len;
    entry_d.pass = stage_q[6].pass;
    entry_d.slot = slot_ptr_q;
    entry_d.epoch = stage_q[6].epoch;

    // Take a restart of the decision cycle here. Stage 5 read the count before
    // it, and the copy engine marks only entries pushed before a restart.
    entry_d.stale = stage_q[6].stale || moved[beam6];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      push_q <= 1'b0;
      refused_q <= 1'b0;
    end else if (decide || out_valid_q || ctrl_all_clear) begin
      out_valid_q <= decide && !ctrl_all_clear;
      push_q <= admit && !ctrl_all_clear;
      refused_q <= decide && !admit && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      out_trigger_q <= trigger_d;
      entry_q <= entry_d;
    end
  end

  assign adm_cq_valid = out_valid_q;
  assign adm_cq_trigger = out_trigger_q;
  assign adm_queue_push = push_q;
  assign adm_queue_entry = entry_q;
  assign adm_ctrl_refused = refused_q;
  assign adm_ctrl_fill = fill_q;

  // Busy while a request or a clear is in a stage
  always_comb begin
    adm_busy = out_valid_q;
    for (int stage = 1; stage <= STAGES; stage++) begin
      adm_busy = adm_busy || stage_valid_q[stage] || stage_clear_q[stage];
    end
  end

endmodule
