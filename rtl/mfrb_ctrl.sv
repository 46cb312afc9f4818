// Control and register file

module mfrb_ctrl
  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;
#(
  parameter int unsigned FIFO_LEVEL_W = IN_FIFO_LEVEL_W
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [REG_ADDR_W-1:0] paddr,
  input  logic [          31:0] pwdata,
  input  logic [           3:0] pstrb,
  output logic [          31:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq,

  // Port activity for the search reset
  input logic s_axis_tvalid,
  input logic s_axis_tready,
  input logic s_axis_tlast,
  input logic m_axis_tvalid,
  input logic m_axis_tready,
  input logic m_axis_tlast,

  // Broadcasts
  output logic                        ctrl_all_halt,
  output logic                        ctrl_all_clear,
  output cfg_commit_t                 ctrl_all_commit,
  output bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  output mem_cfg_t                    ctrl_all_mem_cfg,

  // Ingest
  output logic                          ctrl_ing_enable,
  output logic       [       GAP_W-1:0] ctrl_ing_lag_limit,
  output logic                          ctrl_ing_commit_hold,
  input  logic                          ing_ctrl_commit_ack,
  input  logic       [       SEQ_W-1:0] ing_ctrl_newest_seq,
  input  logic                          ing_ctrl_newest_valid,
  input  logic       [   NUM_BEAMS-1:0] ing_ctrl_started,
  input  logic       [   NUM_BEAMS-1:0] ing_ctrl_lost,
  input  ing_event_t                    ing_ctrl_event,
  input  logic       [FIFO_LEVEL_W-1:0] ing_ctrl_fifo_level,
  input  logic       [FIFO_LEVEL_W-1:0] ing_ctrl_fifo_hwm,
  output logic                          ctrl_ing_hwm_clear,
  output logic       [             7:0] ctrl_ing_beam_sel,
  input  logic       [       SEQ_W-1:0] ing_ctrl_beam_exp,
  input  logic                          ing_ctrl_beam_started,
  input  logic                          ing_ctrl_beam_lost,
  input  logic                          ing_ctrl_beam_held,
  input  logic                          ing_ctrl_idle,

  // Front end
  output logic        [         31:0]                 ctrl_rfi_seed,
  input  logic                                        rfi_ctrl_idle,
  input  logic                                        nrm_ctrl_idle,
  input  logic                                        inj_ctrl_idle,
  input  logic                                        dec_ctrl_idle,
  input  logic                                        rw_ctrl_idle,
  input  logic                                        rw_ctrl_overrun,
  input  ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state,

  // Memory manager
  output logic       [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] ctrl_mm_weight,
  input  mm_status_t                                   mm_ctrl_status,
  input  logic                                         mm_ctrl_rd_err,
  input  logic                                         mm_ctrl_wr_err,

  // Back end
  input be_event_t             be_ctrl_event,
  input logic                  be_ctrl_oldest_valid,
  input logic      [SEQ_W-1:0] be_ctrl_oldest_seq,
  input logic                  be_ctrl_idle,
  input logic                  out_ctrl_idle,
  input logic      [      7:0] dma_ctrl_fill
);

  localparam int unsigned MASK_WORDS = NUM_CHANNELS / 32;
  localparam int unsigned BEAM_IDX_W = BEAM_W;
  localparam int unsigned SR_SETTLE = 2;
  localparam int unsigned START_SETTLE = 4 * IN_FIFO_DEPTH + 1024;
  localparam int unsigned START_SETTLE_W = $clog2(START_SETTLE + 1);
  localparam int unsigned INC_W = GAP_W;
  localparam int unsigned REG_WORD_LSB = 2;
  localparam logic [31:0] INJ_CTRL_MASK = 32'h0000_1F01;
  localparam logic [31:0] INJ_SHAPE_MASK = 32'hFF07_FFFF;

  typedef enum logic [1:0] {
    SR_IDLE,
    SR_HALT,
    SR_CLEAR
  } sr_state_e;

  // Register storage
  logic control_enable_q;
  logic [31:0] event_q;
  logic [31:0] irq_enable_q;
  logic [GAP_W-1:0] lag_limit_q;
  logic [31:0] rfi_seed_q;
  logic [15:0] mm_weight_q;
  logic [7:0] beam_sel_q;
  mem_cfg_t mem_cfg_q;
  logic [SEQ_W-1:0] commit_seq_q;
  logic [18:0] sh_rfi_clip_q;
  logic [31:0] sh_rfi_scale_q;
  logic [11:0] sh_norm_gain_q;
  logic [NUM_PASSES-1:0] sh_pass_en_q;
  logic [15:0] sh_trial_thresh_q;
  logic [15:0] sh_trig_thresh_q;
  logic [31:0] sh_clus_link_q;
  logic [15:0] sh_clus_window_q;
  logic [31:0] sh_rate_q;
  logic [15:0] sh_rate_window_q;
  logic [NUM_INJ-1:0][31:0] sh_inj_ctrl_q;
  logic [NUM_INJ-1:0][SEQ_W-1:0] sh_inj_start_q;
  logic [NUM_INJ-1:0][31:0] sh_inj_shape_q;
  logic [MASK_WORDS-1:0][31:0] sh_mask_q;

  // Access decode
  logic apb_setup;
  logic apb_write;
  logic release_write;
  logic [7:0] release_next;
  logic [REG_ADDR_W-1:0] word_addr;
  logic [31:0] read_data_d;
  logic [31:0] read_data_q;
  logic read_error_d;
  logic [31:0] strb_mask;
  logic [NUM_COUNTERS-1:0][31:0] counter_value;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] counter_inc;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [31:0] event_set;

  // Search reset and commits
  sr_state_e sr_state_q;
  logic [1:0] sr_settle_q;
  logic s_in_packet_q;
  logic m_in_record_q;
  logic sr_quiet;
  logic fe_drained;
  logic fe_idle;
  logic sr_start;
  logic sr_busy;
  logic search_clear;
  logic commit_req;
  logic commit_setup_q;
  logic bank_hold;
  logic bank_pending;
  logic bank_refused;
  logic [1:0] bank_reason;
  logic [BANK_W-1:0] bank_last;
  logic bank_refused_pulse;
  cfg_set_t shadow_set;

  // Oldest position scan
  logic [BEAM_IDX_W-1:0] scan_beam_q;
  logic pick_valid_q;
  logic pick_live_q;
  logic pick_last_q;
  logic [SEQ_W-1:0] pick_pos_q;
  logic scan_found_q;
  logic [SEQ_W-1:0] scan_min_q;
  logic sweep_done_q;
  logic sweep_found_q;
  logic [SEQ_W-1:0] sweep_min_q;
  logic oldest_valid_q;
  logic [SEQ_W-1:0] oldest_seq_q;
  logic scan_stop;
  logic scan_last;
  logic fold_take;
  logic fold_found;
  logic [SEQ_W-1:0] fold_min;
  logic [NUM_BEAMS-1:0] started_seen_q;
  logic [START_SETTLE_W-1:0] start_settle_q;
  logic beam_restart;

  assign apb_setup = psel && !penable;
  assign apb_write = psel && penable && pwrite;
  assign word_addr = {paddr[REG_ADDR_W-1:REG_WORD_LSB], {REG_WORD_LSB{1'b0}}};
  assign pready = 1'b1;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      strb_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic [GAP_W-1:0] clamp_lag(input logic [GAP_W-1:0] value);
    if (value == '0) begin
      return GAP_W'(1);
    end else if (value > GAP_W'(GAP_MAX)) begin
      return GAP_W'(GAP_MAX);
    end
    return value;
  endfunction

  function automatic logic [8:0] clamp_slots(input logic [8:0] value);
    if (value == '0) begin
      return 9'd1;
    end else if (value > 9'd256) begin
      return 9'd256;
    end
    return value;
  endfunction

  // Pass a CUTOUT_RELEASE write on in its access cycle
  // The cut-out unit registers the count again, so the written value goes out
  // beside the register to keep a released slot free from the cycle after the
  // access.
  assign release_write = apb_write && (word_addr == REG_CUTOUT_RELEASE) && pstrb[0];
  assign release_next  = release_write ? pwdata[7:0] : mem_cfg_q.cutout_release;

  // Global and memory registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_enable_q <= 1'b0;
      irq_enable_q <= '0;
      lag_limit_q <= LAG_LIMIT_RESET;
      rfi_seed_q <= RFI_SEED_RESET;
      mm_weight_q <= MM_WEIGHT_RESET;
      mem_cfg_q.hist_base <= HIST_BASE_RESET;
      mem_cfg_q.p1_base <= P1_BASE_RESET;
      mem_cfg_q.p2_base <= P2_BASE_RESET;
      mem_cfg_q.fdmt_base <= FDMT_BASE_RESET;
      mem_cfg_q.plane_base <= PLANE_BASE_RESET;
      mem_cfg_q.cutout_base <= CUTOUT_BASE_RESET;
      mem_cfg_q.cutout_slots <= CUTOUT_SLOTS_RESET;
      mem_cfg_q.cutout_slot_size <= CUTOUT_SLOT_SIZE_RESET;
      mem_cfg_q.cutout_release <= '0;
      commit_seq_q <= '0;
    end else if (apb_write) begin
      unique case (word_addr)
        REG_CONTROL: begin
          if (pstrb[0]) begin
            control_enable_q <= pwdata[0];
          end
        end
        REG_IRQ_ENABLE: irq_enable_q <= merge(irq_enable_q, pwdata, strb_mask) & EVT_IMPLEMENTED;
        REG_LAG_LIMIT: lag_limit_q <= clamp_lag(GAP_W'(merge(32'(lag_limit_q), pwdata, strb_mask)));
        REG_RFI_SEED: rfi_seed_q <= merge(rfi_seed_q, pwdata, strb_mask);
        REG_MM_WEIGHT: mm_weight_q <= 16'(merge(32'(mm_weight_q), pwdata, strb_mask));
        REG_HIST_BASE:
        mem_cfg_q.hist_base <= PAGE_W'(merge(32'(mem_cfg_q.hist_base), pwdata, strb_mask));
        REG_P1_BASE: mem_cfg_q.p1_base <= PAGE_W'(merge(32'(mem_cfg_q.p1_base), pwdata, strb_mask));
        REG_P2_BASE: mem_cfg_q.p2_base <= PAGE_W'(merge(32'(mem_cfg_q.p2_base), pwdata, strb_mask));
        REG_FDMT_BASE:
        mem_cfg_q.fdmt_base <= PAGE_W'(merge(32'(mem_cfg_q.fdmt_base), pwdata, strb_mask));
        REG_PLANE_BASE:
        mem_cfg_q.plane_base <= PAGE_W'(merge(32'(mem_cfg_q.plane_base), pwdata, strb_mask));
        REG_CUTOUT_BASE:
        mem_cfg_q.cutout_base <= PAGE_W'(merge(32'(mem_cfg_q.cutout_base), pwdata, strb_mask));
        REG_CUTOUT_SLOTS:
        mem_cfg_q.cutout_slots <= clamp_slots(
            9'(merge(32'(mem_cfg_q.cutout_slots), pwdata, strb_mask))
        );
        REG_CUTOUT_SLOT_SIZE:
        mem_cfg_q.cutout_slot_size <= 20'(merge(
            32'(mem_cfg_q.cutout_slot_size), pwdata, strb_mask
        ));
        REG_CUTOUT_RELEASE: mem_cfg_q.cutout_release <= release_next;
        REG_COMMIT_SEQ_LO: commit_seq_q[31:0] <= merge(commit_seq_q[31:0], pwdata, strb_mask);
        REG_COMMIT_SEQ_HI:
        commit_seq_q[SEQ_W-1:32] <= 16'(merge(32'(commit_seq_q[SEQ_W-1:32]), pwdata, strb_mask));
        default: ;
      endcase
    end
  end

  // Load BEAM_SEL in the setup cycle of its write, so that ingest has
  // registered the new beam's view by the setup cycle of a read that follows
  // at once. The access cycle loads the same value again, so a write whose
  // setup cycle falls in reset is still taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_sel_q <= '0;
    end else if (psel && pwrite && (word_addr == REG_BEAM_SEL)) begin
      beam_sel_q <= 8'(merge(32'(beam_sel_q), pwdata, strb_mask));
    end
  end

  // Shadow set registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_rfi_clip_q <= SH_RFI_CLIP_RESET[18:0];
      sh_rfi_scale_q <= SH_RFI_SCALE_RESET;
      sh_norm_gain_q <= SH_NORM_GAIN_RESET;
      sh_pass_en_q <= SH_PASS_EN_RESET;
      sh_trial_thresh_q <= SH_TRIAL_THRESH_RESET;
      sh_trig_thresh_q <= SH_TRIG_THRESH_RESET;
      sh_clus_link_q <= SH_CLUS_LINK_RESET;
      sh_clus_window_q <= SH_CLUS_WINDOW_RESET;
      sh_rate_q <= SH_RATE_RESET;
      sh_rate_window_q <= SH_RATE_WINDOW_RESET;
      sh_inj_ctrl_q <= '0;
      sh_inj_start_q <= '0;
      sh_inj_shape_q <= '0;
      sh_mask_q <= '0;
    end else if (apb_write) begin
      unique case (word_addr)
        REG_SH_RFI_CLIP: sh_rfi_clip_q <= 19'(merge(32'(sh_rfi_clip_q), pwdata, strb_mask));
        REG_SH_RFI_SCALE: sh_rfi_scale_q <= merge(sh_rfi_scale_q, pwdata, strb_mask);
        REG_SH_NORM_GAIN: sh_norm_gain_q <= 12'(merge(32'(sh_norm_gain_q), pwdata, strb_mask));
        REG_SH_PASS_EN: sh_pass_en_q <= NUM_PASSES'(merge(32'(sh_pass_en_q), pwdata, strb_mask));
        REG_SH_TRIAL_THRESH:
        sh_trial_thresh_q <= 16'(merge(32'(sh_trial_thresh_q), pwdata, strb_mask));
        REG_SH_TRIG_THRESH:
        sh_trig_thresh_q <= 16'(merge(32'(sh_trig_thresh_q), pwdata, strb_mask));
        REG_SH_CLUS_LINK: sh_clus_link_q <= merge(sh_clus_link_q, pwdata, strb_mask);
        REG_SH_CLUS_WINDOW:
        sh_clus_window_q <= 16'(merge(32'(sh_clus_window_q), pwdata, strb_mask));
        REG_SH_RATE: sh_rate_q <= merge(sh_rate_q, pwdata, strb_mask);
        REG_SH_RATE_WINDOW:
        sh_rate_window_q <= 16'(merge(32'(sh_rate_window_q), pwdata, strb_mask));
        default: begin
          for (int prog = 0; prog < NUM_INJ; prog++) begin
            if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog)) begin
              sh_inj_ctrl_q[prog] <= merge(sh_inj_ctrl_q[prog], pwdata, strb_mask) & INJ_CTRL_MASK;
            end
            if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 4)) begin
              sh_inj_start_q[prog][31:0] <= merge(sh_inj_start_q[prog][31:0], pwdata, strb_mask);
            end
            if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 8)) begin
              sh_inj_start_q[prog][SEQ_W-1:32] <=
                  16'(merge(32'(sh_inj_start_q[prog][SEQ_W-1:32]), pwdata, strb_mask));
            end
            if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 12)) begin
              sh_inj_shape_q[prog] <= merge(sh_inj_shape_q[prog], pwdata, strb_mask) &
                  INJ_SHAPE_MASK;
            end
          end
          for (int word = 0; word < MASK_WORDS; word++) begin
            if (word_addr == REG_SH_MASK_BASE + REG_ADDR_W'(4 * word)) begin
              sh_mask_q[word] <= merge(sh_mask_q[word], pwdata, strb_mask);
            end
          end
        end
      endcase
    end
  end

  // Assemble the shadow set
  always_comb begin
    shadow_set = '0;
    shadow_set.rfi_mask = sh_mask_q;
    shadow_set.rfi_clip_k = sh_rfi_clip_q[7:0];
    shadow_set.rfi_mean_shift = sh_rfi_clip_q[11:8];
    shadow_set.rfi_scale_shift = sh_rfi_clip_q[15:12];
    shadow_set.rfi_clip_en = sh_rfi_clip_q[16];
    shadow_set.rfi_automask_en = sh_rfi_clip_q[17];
    shadow_set.rfi_zdm_en = sh_rfi_clip_q[18];
    shadow_set.rfi_scale_min = sh_rfi_scale_q[15:0];
    shadow_set.rfi_scale_max = sh_rfi_scale_q[31:16];
    shadow_set.norm_gain = sh_norm_gain_q;
    shadow_set.pass_en = sh_pass_en_q;
    shadow_set.trial_thresh = sh_trial_thresh_q;
    shadow_set.trig_thresh = sh_trig_thresh_q;
    shadow_set.clus_time_link = sh_clus_link_q[15:0];
    shadow_set.clus_dm_link = sh_clus_link_q[27:16];
    shadow_set.clus_width_link = sh_clus_link_q[31:28];
    shadow_set.clus_max_window = sh_clus_window_q;
    shadow_set.cand_rate = sh_rate_q[15:0];
    shadow_set.trig_rate = sh_rate_q[31:16];
    shadow_set.rate_window = sh_rate_window_q;
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      inj_prog_t inj_program;
      inj_program.enable = sh_inj_ctrl_q[prog][0];
      inj_program.beam = sh_inj_ctrl_q[prog][12:8];
      inj_program.start = sh_inj_start_q[prog];
      inj_program.dm = sh_inj_shape_q[prog][11:0];
      inj_program.width = sh_inj_shape_q[prog][18:12];
      inj_program.amplitude = sh_inj_shape_q[prog][31:24];
      shadow_set.inj[prog] = inj_program;
    end
  end

  // Commit request from software
  assign commit_req = apb_write && (word_addr == REG_COMMIT) && pstrb[0] && pwdata[0] &&
                      !bank_pending && (sr_state_q == SR_IDLE);

  // Hold ingest from the setup phase of a commit write, so that a header in
  // the access cycle is compared after the commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_setup_q <= 1'b0;
    end else begin
      commit_setup_q <= apb_setup && pwrite && (word_addr == REG_COMMIT) && pstrb[0] && pwdata[0];
    end
  end

  assign ctrl_ing_commit_hold = commit_setup_q || bank_hold;

  mfrb_ctrl_bank u_bank (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_bank_clear        (search_clear),
    .ctrl_bank_shadow       (shadow_set),
    .ctrl_bank_commit_req   (commit_req),
    .ctrl_bank_commit_seq   (commit_seq_q),
    .ing_ctrl_commit_ack    (ing_ctrl_commit_ack),
    .ing_ctrl_newest_seq    (ing_ctrl_newest_seq),
    .ing_ctrl_newest_valid  (ing_ctrl_newest_valid),
    .ctrl_bank_oldest_valid (oldest_valid_q),
    .ctrl_bank_oldest_seq   (oldest_seq_q),
    .ctrl_ing_commit_hold   (bank_hold),
    .ctrl_all_commit        (ctrl_all_commit),
    .ctrl_all_bank_info     (ctrl_all_bank_info),
    .ctrl_bank_pending      (bank_pending),
    .ctrl_bank_refused      (bank_refused),
    .ctrl_bank_reason       (bank_reason),
    .ctrl_bank_last         (bank_last),
    .ctrl_bank_refused_pulse(bank_refused_pulse)
  );

  // Hold off retirement after a beam starts or resynchronizes. Its new
  // samples are in the front end before the ring writer shows the new
  // epoch, so the ring positions alone would be too new for a while.
  assign beam_restart = (ing_ctrl_started != started_seen_q) || ing_ctrl_event.resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_seen_q <= '0;
      start_settle_q <= '0;
    end else if (beam_restart) begin
      started_seen_q <= ing_ctrl_started;
      start_settle_q <= START_SETTLE_W'(START_SETTLE);
    end else if (start_settle_q != '0) begin
      start_settle_q <= start_settle_q - START_SETTLE_W'(1);
    end
  end

  // Scan the live beams for the oldest pass-0 position. The scan takes three
  // stages (pick a beam, fold it into the sweep, merge with the back end),
  // because a 32-way select and two 48-bit compares do not fit in one cycle.
  // A later result only delays retirement, which is always safe.
  assign scan_stop = search_clear || (sr_state_q != SR_IDLE);
  assign scan_last = (scan_beam_q == BEAM_IDX_W'(NUM_BEAMS - 1));

  // Pick a beam
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_beam_q  <= '0;
      pick_valid_q <= 1'b0;
      pick_live_q  <= 1'b0;
      pick_last_q  <= 1'b0;
      pick_pos_q   <= '0;
    end else if (scan_stop) begin
      scan_beam_q  <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      scan_beam_q  <= scan_last ? '0 : scan_beam_q + BEAM_IDX_W'(1);
      pick_valid_q <= 1'b1;
      pick_live_q  <= ing_ctrl_started[scan_beam_q] && !ing_ctrl_lost[scan_beam_q];
      pick_last_q  <= scan_last;
      pick_pos_q   <= rw_all_ring_state[scan_beam_q][0].durable;
    end
  end

  // Fold it into the sweep
  assign fold_take = pick_valid_q && pick_live_q && (!scan_found_q || seq_before(
      pick_pos_q, scan_min_q
  ));
  assign fold_found = scan_found_q || fold_take;
  assign fold_min = fold_take ? pick_pos_q : scan_min_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_found_q <= 1'b0;
      scan_min_q <= '0;
      sweep_done_q <= 1'b0;
      sweep_found_q <= 1'b0;
      sweep_min_q <= '0;
    end else if (scan_stop) begin
      scan_found_q <= 1'b0;
      sweep_done_q <= 1'b0;
    end else if (pick_valid_q && pick_last_q) begin
      scan_found_q  <= 1'b0;
      sweep_done_q  <= 1'b1;
      sweep_found_q <= fold_found;
      sweep_min_q   <= fold_min;
    end else begin
      sweep_done_q <= 1'b0;
      if (fold_take) begin
        scan_found_q <= 1'b1;
        scan_min_q   <= pick_pos_q;
      end
    end
  end

  // Merge the sweep with the back end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_valid_q <= 1'b0;
      oldest_seq_q   <= '0;
    end else if (scan_stop) begin
      oldest_valid_q <= 1'b0;
    end else if (sweep_done_q) begin
      oldest_valid_q <= (sweep_found_q || be_ctrl_oldest_valid) && (start_settle_q == '0) &&
                        !beam_restart;
      if (sweep_found_q && be_ctrl_oldest_valid) begin
        oldest_seq_q <= seq_before(sweep_min_q, be_ctrl_oldest_seq) ? sweep_min_q :
            be_ctrl_oldest_seq;
      end else begin
        oldest_seq_q <= sweep_found_q ? sweep_min_q : be_ctrl_oldest_seq;
      end
    end
  end

  // Track packet and record boundaries on the streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_in_packet_q <= 1'b0;
      m_in_record_q <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        s_in_packet_q <= !s_axis_tlast;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        m_in_record_q <= !m_axis_tlast;
      end
    end
  end

  // Run the software search reset
  assign sr_start = apb_write && (word_addr == REG_CONTROL) && pstrb[0] && pwdata[1] &&
                    (sr_state_q == SR_IDLE);
  // Wait for the front end to drain as well, because its FIFOs have no clear.
  // The ring writer drops what reaches it under halt, so nothing is written.
  assign fe_drained = (ing_ctrl_fifo_level == '0) && ing_ctrl_idle && rfi_ctrl_idle &&
                      nrm_ctrl_idle && inj_ctrl_idle && dec_ctrl_idle;
  assign fe_idle = ing_ctrl_idle && rfi_ctrl_idle && nrm_ctrl_idle && inj_ctrl_idle &&
                   dec_ctrl_idle && rw_ctrl_idle;
  assign sr_quiet = fe_drained && mm_ctrl_status.idle && rw_ctrl_idle && be_ctrl_idle && out_ctrl_idle &&
                    !s_in_packet_q && !m_in_record_q;
  assign search_clear = (sr_state_q == SR_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_state_q  <= SR_IDLE;
      sr_settle_q <= '0;
    end else begin
      unique case (sr_state_q)
        SR_IDLE: begin
          sr_settle_q <= '0;
          if (sr_start) begin
            sr_state_q <= SR_HALT;
          end
        end
        SR_HALT: begin
          if (!sr_quiet) begin
            sr_settle_q <= '0;
          end else if (sr_settle_q == 2'(SR_SETTLE)) begin
            sr_state_q <= SR_CLEAR;
          end else begin
            sr_settle_q <= sr_settle_q + 2'd1;
          end
        end
        SR_CLEAR: sr_state_q <= SR_IDLE;
        default:  sr_state_q <= SR_IDLE;
      endcase
    end
  end

  assign sr_busy = (sr_state_q != SR_IDLE);
  assign ctrl_all_halt = sr_busy;
  assign ctrl_all_clear = search_clear;

  // Map events to counters
  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_HDR_ERR] = INC_W'(ing_ctrl_event.hdr_err);
    counter_inc[CNT_BEAM_ERR] = INC_W'(ing_ctrl_event.beam_err);
    counter_inc[CNT_LEN_ERR] = INC_W'(ing_ctrl_event.len_err);
    counter_inc[CNT_DUP] = INC_W'(ing_ctrl_event.dup);
    counter_inc[CNT_JUMP] = INC_W'(ing_ctrl_event.jump);
    counter_inc[CNT_RESYNC] = INC_W'(ing_ctrl_event.resync);
    counter_inc[CNT_GAP_SAMPLES] = ing_ctrl_event.gap_samples;
    counter_inc[CNT_LAG_SAMPLES] = ing_ctrl_event.lag_samples;
    counter_inc[CNT_FLAGGED] = INC_W'(ing_ctrl_event.flagged);
    counter_inc[CNT_BEAM_LOST] = INC_W'(ing_ctrl_event.beam_lost);
    counter_inc[CNT_RING_OVERRUN] = INC_W'(rw_ctrl_overrun);
    counter_inc[CNT_COMMIT_REFUSED] = INC_W'(bank_refused_pulse);
    counter_inc[CNT_MEM_ERR] = INC_W'(mm_ctrl_rd_err) + INC_W'(mm_ctrl_wr_err);
    counter_inc[CNT_RESYNC_DROP] = INC_W'(ing_ctrl_event.resync_drop);
    counter_inc[CNT_IN_STALL] = INC_W'(ing_ctrl_event.in_stall);
    counter_inc[CNT_SPECTRA] = INC_W'(ing_ctrl_event.spectrum);
    counter_inc[CNT_CANDIDATES] = INC_W'(be_ctrl_event.candidate);
    counter_inc[CNT_TRIGGERS] = INC_W'(be_ctrl_event.trigger);
    counter_inc[CNT_CAND_DROP_RATE] = INC_W'(be_ctrl_event.cand_drop_rate);
    counter_inc[CNT_CAND_DROP_FULL] = INC_W'(be_ctrl_event.cand_drop_full);
    counter_inc[CNT_TRIG_DROP_RATE] = INC_W'(be_ctrl_event.trig_drop_rate);
    counter_inc[CNT_TRIG_DROP_FULL] = INC_W'(be_ctrl_event.trig_drop_full);
    counter_inc[CNT_CLUSTER_EVICT] = INC_W'(be_ctrl_event.cluster_evict);
    counter_inc[CNT_LATE_DROP] = INC_W'(be_ctrl_event.late_drop);
    counter_inc[CNT_CUTOUT_DONE] = INC_W'(be_ctrl_event.cutout_done);
    counter_inc[CNT_CUTOUT_REFUSED] = INC_W'(be_ctrl_event.cutout_refused);
    counter_inc[CNT_CUTOUT_INCOMPLETE] = INC_W'(be_ctrl_event.cutout_incomplete);
    counter_inc[CNT_BLOCKS] = INC_W'(be_ctrl_event.block_done);
    counter_inc[CNT_CUTOUT_TIMEOUT] = INC_W'(be_ctrl_event.cutout_timeout);
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    assign counter_clear[index] = apb_write && (word_addr == REG_CNT_BASE + REG_ADDR_W'(4 * index));

    mfrb_ctrl_counter #(
      .COUNT_W(32),
      .INC_W  (INC_W)
    ) u_counter (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_clear    (counter_clear[index]),
      .cnt_increment(counter_inc[index]),
      .cnt_value    (counter_value[index])
    );
  end

  // Collect event bits
  always_comb begin
    event_set = '0;
    event_set[EVT_HDR_ERR] = ing_ctrl_event.hdr_err;
    event_set[EVT_BEAM_ERR] = ing_ctrl_event.beam_err;
    event_set[EVT_LEN_ERR] = ing_ctrl_event.len_err;
    event_set[EVT_DUP] = ing_ctrl_event.dup;
    event_set[EVT_JUMP] = ing_ctrl_event.jump;
    event_set[EVT_RESYNC] = ing_ctrl_event.resync;
    event_set[EVT_GAP] = (ing_ctrl_event.gap_samples != '0);
    event_set[EVT_LAG_FILL] = (ing_ctrl_event.lag_samples != '0);
    event_set[EVT_BEAM_LOST] = ing_ctrl_event.beam_lost;
    event_set[EVT_RING_OVERRUN] = rw_ctrl_overrun;
    event_set[EVT_COMMIT_REFUSED] = bank_refused_pulse;
    event_set[EVT_MEM_ERR] = mm_ctrl_rd_err || mm_ctrl_wr_err;
    event_set[EVT_RESYNC_DROP] = ing_ctrl_event.resync_drop;
    event_set[EVT_SEARCH_RESET_DONE] = search_clear;
    event_set[EVT_FLAGGED] = ing_ctrl_event.flagged;
    event_set[EVT_CANDIDATE] = be_ctrl_event.candidate;
    event_set[EVT_TRIGGER] = be_ctrl_event.trigger;
    event_set[EVT_CAND_DROP] = be_ctrl_event.cand_drop_rate || be_ctrl_event.cand_drop_full;
    event_set[EVT_TRIG_DROP] = be_ctrl_event.trig_drop_rate || be_ctrl_event.trig_drop_full;
    event_set[EVT_CLUSTER_EVICT] = be_ctrl_event.cluster_evict;
    event_set[EVT_LATE_DROP] = be_ctrl_event.late_drop;
    event_set[EVT_CUTOUT_DONE] = be_ctrl_event.cutout_done;
    event_set[EVT_CUTOUT_REFUSED] = be_ctrl_event.cutout_refused;
    event_set[EVT_CUTOUT_INCOMPLETE] = be_ctrl_event.cutout_incomplete;
    event_set[EVT_CUTOUT_TIMEOUT] = be_ctrl_event.cutout_timeout;
  end

  // Keep sticky events, a new event beats the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      irq <= 1'b0;
    end else begin
      if (apb_write && word_addr == REG_EVENT) begin
        event_q <= (event_q & ~(pwdata & strb_mask)) | event_set;
      end else begin
        event_q <= event_q | event_set;
      end
      irq <= |(event_q & irq_enable_q);
    end
  end

  // Select read data in the setup phase
  always_comb begin
    read_data_d  = '0;
    read_error_d = 1'b0;
    unique case (word_addr)
      REG_ID: read_data_d = ID_VALUE;
      REG_HWCFG: begin
        read_data_d = MAP_VERSION;
        read_data_d[7:0] = 8'(NUM_BEAMS);
        read_data_d[11:8] = 4'($clog2(NUM_CHANNELS));
        read_data_d[15:12] = 4'($clog2(NUM_DELAYS));
      end
      REG_CONTROL: read_data_d = {30'b0, sr_busy, control_enable_q};
      REG_STATUS: begin
        read_data_d[0] = sr_busy;
        read_data_d[1] = mm_ctrl_status.idle;
        read_data_d[2] = (ing_ctrl_fifo_level == '0);
        read_data_d[3] = |ing_ctrl_lost;
        read_data_d[4] = fe_idle;
        read_data_d[5] = be_ctrl_idle;
      end
      REG_EVENT: read_data_d = event_q;
      REG_IRQ_ENABLE: read_data_d = irq_enable_q;
      REG_LAG_LIMIT: read_data_d = 32'(lag_limit_q);
      REG_IN_FIFO_HWM: read_data_d = 32'(ing_ctrl_fifo_hwm);
      REG_IN_FIFO_LEVEL: read_data_d = 32'(ing_ctrl_fifo_level);
      REG_RFI_SEED: read_data_d = rfi_seed_q;
      REG_MM_WEIGHT: read_data_d = 32'(mm_weight_q);
      REG_MM_STATUS: begin
        read_data_d[6:0]  = mm_ctrl_status.reads_outstanding;
        read_data_d[15:8] = mm_ctrl_status.writes_outstanding;
        read_data_d[16]   = mm_ctrl_status.idle;
      end
      REG_BEAM_SEL: read_data_d = 32'(beam_sel_q);
      REG_BEAM_EXP_LO: read_data_d = ing_ctrl_beam_exp[31:0];
      REG_BEAM_EXP_HI: begin
        read_data_d[15:0] = ing_ctrl_beam_exp[SEQ_W-1:32];
        read_data_d[16]   = ing_ctrl_beam_started;
        read_data_d[17]   = ing_ctrl_beam_lost;
        read_data_d[18]   = ing_ctrl_beam_held;
      end
      REG_HIST_BASE: read_data_d = 32'(mem_cfg_q.hist_base);
      REG_P1_BASE: read_data_d = 32'(mem_cfg_q.p1_base);
      REG_P2_BASE: read_data_d = 32'(mem_cfg_q.p2_base);
      REG_FDMT_BASE: read_data_d = 32'(mem_cfg_q.fdmt_base);
      REG_PLANE_BASE: read_data_d = 32'(mem_cfg_q.plane_base);
      REG_CUTOUT_BASE: read_data_d = 32'(mem_cfg_q.cutout_base);
      REG_CUTOUT_SLOTS: read_data_d = 32'(mem_cfg_q.cutout_slots);
      REG_CUTOUT_SLOT_SIZE: read_data_d = 32'(mem_cfg_q.cutout_slot_size);
      REG_CUTOUT_RELEASE: read_data_d = 32'(mem_cfg_q.cutout_release);
      REG_CUTOUT_FILL: read_data_d = 32'(dma_ctrl_fill);
      REG_COMMIT_SEQ_LO: read_data_d = commit_seq_q[31:0];
      REG_COMMIT_SEQ_HI: read_data_d = 32'(commit_seq_q[SEQ_W-1:32]);
      REG_COMMIT: read_data_d = '0;
      REG_COMMIT_STATUS: begin
        read_data_d[0]   = bank_refused;
        read_data_d[2:1] = bank_reason;
        read_data_d[3]   = bank_pending;
        read_data_d[5:4] = bank_last;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          read_data_d[8+bank] = ctrl_all_bank_info[bank].valid;
        end
      end
      REG_SH_RFI_CLIP: read_data_d = 32'(sh_rfi_clip_q);
      REG_SH_RFI_SCALE: read_data_d = sh_rfi_scale_q;
      REG_SH_NORM_GAIN: read_data_d = 32'(sh_norm_gain_q);
      REG_SH_PASS_EN: read_data_d = 32'(sh_pass_en_q);
      REG_SH_TRIAL_THRESH: read_data_d = 32'(sh_trial_thresh_q);
      REG_SH_TRIG_THRESH: read_data_d = 32'(sh_trig_thresh_q);
      REG_SH_CLUS_LINK: read_data_d = sh_clus_link_q;
      REG_SH_CLUS_WINDOW: read_data_d = 32'(sh_clus_window_q);
      REG_SH_RATE: read_data_d = sh_rate_q;
      REG_SH_RATE_WINDOW: read_data_d = 32'(sh_rate_window_q);
      default: begin
        read_error_d = 1'b1;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (word_addr == REG_BANK_EFF_BASE + REG_ADDR_W'(8 * bank)) begin
            read_data_d  = ctrl_all_bank_info[bank].eff[31:0];
            read_error_d = 1'b0;
          end
          if (word_addr == REG_BANK_EFF_BASE + REG_ADDR_W'(8 * bank + 4)) begin
            read_data_d  = 32'(ctrl_all_bank_info[bank].eff[SEQ_W-1:32]);
            read_error_d = 1'b0;
          end
        end
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (word_addr == REG_CNT_BASE + REG_ADDR_W'(4 * index)) begin
            read_data_d  = counter_value[index];
            read_error_d = 1'b0;
          end
        end
        for (int prog = 0; prog < NUM_INJ; prog++) begin
          if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog)) begin
            read_data_d  = sh_inj_ctrl_q[prog];
            read_error_d = 1'b0;
          end
          if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 4)) begin
            read_data_d  = sh_inj_start_q[prog][31:0];
            read_error_d = 1'b0;
          end
          if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 8)) begin
            read_data_d  = 32'(sh_inj_start_q[prog][SEQ_W-1:32]);
            read_error_d = 1'b0;
          end
          if (word_addr == REG_SH_INJ_BASE + REG_ADDR_W'(16 * prog + 12)) begin
            read_data_d  = sh_inj_shape_q[prog];
            read_error_d = 1'b0;
          end
        end
        for (int word = 0; word < MASK_WORDS; word++) begin
          if (word_addr == REG_SH_MASK_BASE + REG_ADDR_W'(4 * word)) begin
            read_data_d  = sh_mask_q[word];
            read_error_d = 1'b0;
          end
        end
      end
    endcase
  end

  // Register read data and the error for the access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
      pslverr <= 1'b0;
    end else if (apb_setup) begin
      read_data_q <= pwrite ? '0 : read_data_d;
      pslverr <= read_error_d;
    end
  end

  assign prdata = read_data_q;

  // Drive the static outputs
  always_comb begin
    ctrl_all_mem_cfg = mem_cfg_q;
    ctrl_all_mem_cfg.cutout_release = release_next;
  end

  assign ctrl_ing_enable = control_enable_q;
  assign ctrl_ing_lag_limit = lag_limit_q;
  assign ctrl_ing_hwm_clear = apb_write && (word_addr == REG_IN_FIFO_HWM);
  assign ctrl_ing_beam_sel = beam_sel_q;
  assign ctrl_rfi_seed = rfi_seed_q;

  always_comb begin
    for (int client = 0; client < MM_CLIENTS - 1; client++) begin
      ctrl_mm_weight[client] = mm_weight_q[client*MM_WEIGHT_W+:MM_WEIGHT_W];
    end
  end

endmodule
