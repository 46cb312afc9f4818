// RFI excision

module mfrb_rfi
  import mfrb_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // RFI starts no memory work, so a halt only needs the pipeline to drain.
  input  logic                        ctrl_all_halt,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                        ctrl_all_clear,
  // verilator lint_off UNUSEDSIGNAL
  // Only the RFI fields of the committed set are stored here.
  input  cfg_commit_t                 ctrl_all_commit,
  // verilator lint_on UNUSEDSIGNAL
  input  bank_info_t  [NUM_BANKS-1:0] ctrl_all_bank_info,
  input  logic        [         31:0] ctrl_rfi_seed,
  input  logic                        ing_rfi_valid,
  input  ing_item_t                   ing_rfi_item,
  output logic                        rfi_ing_ready,
  output logic                        rfi_nrm_valid,
  output rfi_beat_t                   rfi_nrm_beat,
  input  logic                        nrm_rfi_ready,
  output logic                        rfi_ctrl_idle
);

  localparam int unsigned DC_W = STAT_W + 2;
  localparam int unsigned STAT_DEPTH = NUM_BEAMS * FE_BEATS;
  localparam int unsigned STAT_ADDR_W = BEAM_W + FE_BEAT_W;
  localparam int unsigned STAT_WORD_W = FE_LANES * 2 * STAT_W;
  localparam int unsigned STAT_HALVES = 2;
  localparam int unsigned HALF_DEPTH = STAT_DEPTH / STAT_HALVES;
  localparam int unsigned HALF_ADDR_W = STAT_ADDR_W - 1;
  localparam int unsigned BUFFER_DEPTH = 2 * FE_BEATS;
  localparam int unsigned BUFFER_ADDR_W = 1 + FE_BEAT_W;
  localparam int unsigned BUFFER_WORD_W = FE_LANES * (DC_W + STAT_W + 1);
  localparam int unsigned SEED_SCALE_LSB = 16;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ITEM_W = $bits(fe_desc_t) + BANK_W + 1;

  // Unpacked beats
  logic unpack_valid;
  logic admit_unpack_ready;
  logic unpack_is_desc;
  fe_desc_t unpack_desc;
  logic [FE_BEAT_W-1:0] unpack_beat;
  logic [FE_LANES-1:0][7:0] unpack_byte;
  logic unpack_ctrl_idle;

  // Admission
  logic admit_desc_s0;
  logic admit_beat_s0;
  logic zdm_admit_desc_ok;
  logic zdm_admit_beat_ok;
  logic zdm_admit_buffer;
  logic [NUM_BEAMS-1:0] beam_valid_q;
  logic [BEAM_W-1:0] spectrum_beam_q;
  logic spectrum_seed_q;
  logic [STAT_W-1:0] spectrum_seed_mean_q;
  logic [STAT_W-1:0] spectrum_seed_scale_q;
  logic [STAT_W-1:0] seed_scale;
  logic [BANK_W-1:0] sel_bank_s1;

  // Bank fields
  logic [FE_LANES-1:0] cfg_mask_s1;
  logic [NUM_BANKS-1:0][7:0] cfg_clip_k;
  logic [NUM_BANKS-1:0][3:0] cfg_mean_shift;
  logic [NUM_BANKS-1:0][3:0] cfg_scale_shift;
  logic [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_min;
  logic [NUM_BANKS-1:0][STAT_W-1:0] cfg_scale_max;
  logic [NUM_BANKS-1:0] cfg_clip_en;
  logic [NUM_BANKS-1:0] cfg_automask_en;
  logic [NUM_BANKS-1:0] cfg_zdm_en;

  // Statistics to buffers
  logic stat_zdm_valid_s9;
  logic stat_zdm_buffer_s9;
  logic [FE_BEAT_W-1:0] stat_zdm_beat_s9;
  logic [BANK_W-1:0] stat_zdm_bank_s9;
  logic [FE_LANES-1:0][DC_W-1:0] stat_zdm_dev_s9;
  logic [FE_LANES-1:0][STAT_W-1:0] stat_zdm_scale_s9;
  logic [FE_LANES-1:0] stat_zdm_masked_s9;
  logic stat_ctrl_idle;
  logic zdm_ctrl_idle;

  // Item queue and output FIFO
  logic zdm_queue_valid;
  logic [ITEM_W-1:0] zdm_queue_item;
  logic queue_zdm_valid;
  logic [ITEM_W-1:0] queue_zdm_item;
  logic zdm_queue_pop;
  logic zdm_out_valid;
  rfi_beat_t zdm_out_beat;
  logic [OUT_LEVEL_W-1:0] out_zdm_level;
  logic out_zdm_empty;

  // verilator lint_off UNUSEDSIGNAL
  // Credits bound both FIFOs, so these status outputs are only checked.
  logic queue_in_ready;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic queue_full;
  logic queue_empty;
  logic out_in_ready;
  logic out_full;
  // verilator lint_on UNUSEDSIGNAL

  // RAM ports
  logic stat_ram_re;
  logic [STAT_ADDR_W-1:0] stat_ram_raddr;
  logic [STAT_HALVES-1:0][STAT_WORD_W-1:0] stat_ram_rdata;
  logic stat_ram_we;
  logic [STAT_ADDR_W-1:0] stat_ram_waddr;
  logic [STAT_WORD_W-1:0] stat_ram_wdata;
  logic buffer_ram_re;
  logic [BUFFER_ADDR_W-1:0] buffer_ram_raddr;
  logic [BUFFER_WORD_W-1:0] buffer_ram_rdata;
  logic buffer_ram_we;
  logic [BUFFER_ADDR_W-1:0] buffer_ram_waddr;
  logic [BUFFER_WORD_W-1:0] buffer_ram_wdata;

  // Check the sizes
  if ((1 << STAT_ADDR_W) != STAT_DEPTH) begin : g_size_check
    $error("beam count and channel count must be powers of two");
  end

  if (DC_W + 1 > DEV_W) begin : g_width_check
    $error("DEV_W cannot hold a zero-DM corrected deviation");
  end

  mfrb_rfi_unpack u_unpack (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .ing_rfi_valid     (ing_rfi_valid),
    .ing_rfi_item      (ing_rfi_item),
    .rfi_ing_ready     (rfi_ing_ready),
    .unpack_valid      (unpack_valid),
    .admit_unpack_ready(admit_unpack_ready),
    .unpack_is_desc    (unpack_is_desc),
    .unpack_desc       (unpack_desc),
    .unpack_beat       (unpack_beat),
    .unpack_byte       (unpack_byte),
    .unpack_ctrl_idle  (unpack_ctrl_idle)
  );

  // Admit a descriptor or a beat when the zero-DM buffers allow it
  assign admit_unpack_ready = unpack_is_desc ? zdm_admit_desc_ok : zdm_admit_beat_ok;
  assign admit_desc_s0 = unpack_valid && unpack_is_desc && zdm_admit_desc_ok;
  assign admit_beat_s0 = unpack_valid && !unpack_is_desc && zdm_admit_beat_ok;

  // Track the beam valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      beam_valid_q <= '0;
    end else if (admit_desc_s0 && (unpack_desc.kind != FE_GAP)) begin
      beam_valid_q[unpack_desc.beam] <= unpack_desc.kind == FE_SPECTRUM;
    end
  end

  // Latch the spectrum context, a seed scale of 0 counts as 1
  assign seed_scale = (ctrl_rfi_seed[31:SEED_SCALE_LSB] == '0) ? STAT_W'(1) :
                      ctrl_rfi_seed[31:SEED_SCALE_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spectrum_beam_q <= '0;
      spectrum_seed_q <= 1'b0;
      spectrum_seed_mean_q <= '0;
      spectrum_seed_scale_q <= '0;
    end else if (admit_desc_s0 && (unpack_desc.kind == FE_SPECTRUM)) begin
      spectrum_beam_q <= unpack_desc.beam;
      spectrum_seed_q <= !beam_valid_q[unpack_desc.beam];
      spectrum_seed_mean_q <= ctrl_rfi_seed[STAT_W-1:0];
      spectrum_seed_scale_q <= seed_scale;
    end
  end

  // Choose the bank of each item from its sequence number
  mfrb_bank_sel u_bank_sel (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_enable_s0 (admit_desc_s0),
    .sel_seq_s0    (unpack_desc.seq),
    .ctrl_bank_info(ctrl_all_bank_info),
    .sel_bank_s1   (sel_bank_s1)
  );

  mfrb_rfi_cfg u_cfg (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_all_commit(ctrl_all_commit),
    .mask_read_s0   (admit_beat_s0),
    .mask_bank_s0   (sel_bank_s1),
    .mask_beat_s0   (unpack_beat),
    .cfg_mask_s1    (cfg_mask_s1),
    .cfg_clip_k     (cfg_clip_k),
    .cfg_mean_shift (cfg_mean_shift),
    .cfg_scale_shift(cfg_scale_shift),
    .cfg_scale_min  (cfg_scale_min),
    .cfg_scale_max  (cfg_scale_max),
    .cfg_clip_en    (cfg_clip_en),
    .cfg_automask_en(cfg_automask_en),
    .cfg_zdm_en     (cfg_zdm_en)
  );

  mfrb_rfi_stats #(
    .STAT_HALVES(STAT_HALVES)
  ) u_stats (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_all_clear          (ctrl_all_clear),
    .admit_stat_valid_s0     (admit_beat_s0),
    .admit_stat_beam_s0      (spectrum_beam_q),
    .admit_stat_beat_s0      (unpack_beat),
    .admit_stat_buffer_s0    (zdm_admit_buffer),
    .admit_stat_bank_s0      (sel_bank_s1),
    .admit_stat_byte_s0      (unpack_byte),
    .admit_stat_seed_s0      (spectrum_seed_q),
    .admit_stat_seed_mean_s0 (spectrum_seed_mean_q),
    .admit_stat_seed_scale_s0(spectrum_seed_scale_q),
    .cfg_mask_s1             (cfg_mask_s1),
    .cfg_clip_k              (cfg_clip_k),
    .cfg_mean_shift          (cfg_mean_shift),
    .cfg_scale_shift         (cfg_scale_shift),
    .cfg_scale_min           (cfg_scale_min),
    .cfg_scale_max           (cfg_scale_max),
    .cfg_clip_en             (cfg_clip_en),
    .cfg_automask_en         (cfg_automask_en),
    .stat_ram_re             (stat_ram_re),
    .stat_ram_raddr          (stat_ram_raddr),
    .stat_ram_rdata          (stat_ram_rdata),
    .stat_ram_we             (stat_ram_we),
    .stat_ram_waddr          (stat_ram_waddr),
    .stat_ram_wdata          (stat_ram_wdata),
    .stat_zdm_valid_s9       (stat_zdm_valid_s9),
    .stat_zdm_buffer_s9      (stat_zdm_buffer_s9),
    .stat_zdm_beat_s9        (stat_zdm_beat_s9),
    .stat_zdm_bank_s9        (stat_zdm_bank_s9),
    .stat_zdm_dev_s9         (stat_zdm_dev_s9),
    .stat_zdm_scale_s9       (stat_zdm_scale_s9),
    .stat_zdm_masked_s9      (stat_zdm_masked_s9),
    .stat_ctrl_idle          (stat_ctrl_idle)
  );

  // Split the statistics RAM by the top address bit and pipeline both halves.
  // At the full size a half has eight macro groups, so the wrapper's group
  // select stays at eight ways and the half select waits for the next register.
  for (genvar half = 0; half < STAT_HALVES; half++) begin : g_stat_half
    logic half_re;
    logic half_we;

    assign half_re = stat_ram_re && (stat_ram_raddr[STAT_ADDR_W-1] == 1'(half));
    assign half_we = stat_ram_we && (stat_ram_waddr[STAT_ADDR_W-1] == 1'(half));

    mfrb_ram_1r1w #(
      .DEPTH    (HALF_DEPTH),
      .WIDTH    (STAT_WORD_W),
      .PIPELINED(1'b1)
    ) u_stat_ram (
      .clk  (clk),
      .re   (half_re),
      .raddr(stat_ram_raddr[HALF_ADDR_W-1:0]),
      .rdata(stat_ram_rdata[half]),
      .we   (half_we),
      .waddr(stat_ram_waddr[HALF_ADDR_W-1:0]),
      .wdata(stat_ram_wdata)
    );
  end

  mfrb_rfi_zdm #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .OUT_DEPTH  (OUT_DEPTH)
  ) u_zdm (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .admit_zdm_desc_s0 (admit_desc_s0),
    .admit_zdm_desc    (unpack_desc),
    .admit_zdm_beat_s0 (unpack_beat),
    .zdm_admit_desc_ok (zdm_admit_desc_ok),
    .zdm_admit_beat_ok (zdm_admit_beat_ok),
    .zdm_admit_buffer  (zdm_admit_buffer),
    .sel_bank_s1       (sel_bank_s1),
    .cfg_zdm_en        (cfg_zdm_en),
    .stat_zdm_valid_s4 (stat_zdm_valid_s9),
    .stat_zdm_buffer_s4(stat_zdm_buffer_s9),
    .stat_zdm_beat_s4  (stat_zdm_beat_s9),
    .stat_zdm_bank_s4  (stat_zdm_bank_s9),
    .stat_zdm_dev_s4   (stat_zdm_dev_s9),
    .stat_zdm_scale_s4 (stat_zdm_scale_s9),
    .stat_zdm_masked_s4(stat_zdm_masked_s9),
    .buffer_ram_re     (buffer_ram_re),
    .buffer_ram_raddr  (buffer_ram_raddr),
    .buffer_ram_rdata  (buffer_ram_rdata),
    .buffer_ram_we     (buffer_ram_we),
    .buffer_ram_waddr  (buffer_ram_waddr),
    .buffer_ram_wdata  (buffer_ram_wdata),
    .zdm_queue_valid   (zdm_queue_valid),
    .zdm_queue_item    (zdm_queue_item),
    .queue_zdm_valid   (queue_zdm_valid),
    .queue_zdm_item    (queue_zdm_item),
    .zdm_queue_pop     (zdm_queue_pop),
    .zdm_out_valid     (zdm_out_valid),
    .zdm_out_beat      (zdm_out_beat),
    .out_zdm_level     (out_zdm_level),
    .out_zdm_empty     (out_zdm_empty),
    .zdm_ctrl_idle     (zdm_ctrl_idle)
  );

  mfrb_fifo #(
    .WIDTH(ITEM_W),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (zdm_queue_valid),
    .in_ready (queue_in_ready),
    .in_data  (zdm_queue_item),
    .out_valid(queue_zdm_valid),
    .out_ready(zdm_queue_pop),
    .out_data (queue_zdm_item),
    .level    (queue_level),
    .full     (queue_full),
    .empty    (queue_empty)
  );

  mfrb_fifo #(
    .WIDTH($bits(rfi_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (zdm_out_valid),
    .in_ready (out_in_ready),
    .in_data  (zdm_out_beat),
    .out_valid(rfi_nrm_valid),
    .out_ready(nrm_rfi_ready),
    .out_data (rfi_nrm_beat),
    .level    (out_zdm_level),
    .full     (out_full),
    .empty    (out_zdm_empty)
  );

  mfrb_ram_1r1w #(
    .DEPTH(BUFFER_DEPTH),
    .WIDTH(BUFFER_WORD_W)
  ) u_buffer_ram (
    .clk  (clk),
    .re   (buffer_ram_re),
    .raddr(buffer_ram_raddr),
    .rdata(buffer_ram_rdata),
    .we   (buffer_ram_we),
    .waddr(buffer_ram_waddr),
    .wdata(buffer_ram_wdata)
  );

  assign rfi_ctrl_idle = unpack_ctrl_idle && stat_ctrl_idle && zdm_ctrl_idle;

endmodule
