// One 2x decimation stage

module mfrb_decim_pass
  import mfrb_pkg::*;
#(
  parameter int unsigned OUT_PASS = 1
) (
  input  logic      clk,
  input  logic      rst_n,
  input  logic      ctrl_all_clear,
  input  logic      src_dec_valid,
  input  dec_beat_t src_dec_beat,
  output logic      dec_src_ready,
  output logic      dec_dst_valid,
  output dec_beat_t dec_dst_beat,
  input  logic      dst_dec_ready,
  output logic      dec_ctrl_idle
);

  // Read latency of the pipelined RAM wrapper
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned WAIT_STAGES = READ_LATENCY - 1;
  localparam int unsigned STAGES = READ_LATENCY + 2;
  localparam int unsigned OUT_DEPTH = STAGES + 2;
  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(2 * OUT_DEPTH + 1);
  localparam int unsigned RAM_DEPTH = NUM_BEAMS * FE_BEATS / 2;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = FE_LANES * 8;
  localparam int unsigned PAIR_W = 2 * WORD_W;
  localparam int unsigned PROD_W = 18;
  localparam int unsigned ROUND_SHIFT = 8;
  localparam logic signed [PROD_W-1:0] DEC_GAIN = PROD_W'(181);
  localparam logic signed [PROD_W-1:0] DEC_ROUND = PROD_W'(128);
  localparam logic signed [PROD_W-1:0] SAT_MAX = PROD_W'(127);
  localparam logic signed [PROD_W-1:0] SAT_MIN = -PROD_W'(128);
  localparam logic [FE_BEAT_W-1:0] LAST_BEAT = FE_BEAT_W'(FE_BEATS - 1);
  localparam logic [GAP_W-1:0] ONE_SAMPLE = GAP_W'(1);

  typedef enum logic [1:0] {
    MODE_DESC,
    MODE_STORE,
    MODE_COMBINE,
    MODE_FLUSH
  } mode_e;

  // Beat moving through the arithmetic stages
  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
    logic partner_zero;
    logic uses_ram;
    logic upper;
    logic [FE_LANES-1:0][7:0] sample;
  } work_t;

  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
    logic [FE_LANES-1:0][PROD_W-1:0] scaled;
  } prod_t;

  mode_e                            mode_q;
  logic      [     BEAM_W-1:0]      beam_q;
  logic      [  FE_BEAT_W-1:0]      beat_q;
  logic                             partner_zero_q;
  logic                             flush_done_q;
  logic                             flush_desc_sent_q;
  logic      [  NUM_BEAMS-1:0]      partial_valid_q;
  logic      [  NUM_BEAMS-1:0]      partial_zero_q;

  fe_desc_t                         in_desc;
  logic                             in_is_spectrum;
  logic                             in_is_gap;
  logic                             in_is_resync;
  logic                             in_odd;
  logic                             in_partial_live;
  logic                             needs_flush;
  logic                             credit_ok;
  logic                             take;
  logic                             flush_step;
  logic                             flush_last;
  logic                             beat_step;
  logic                             beam_update;

  logic      [      GAP_W-1:0]      gap_out_count;
  logic      [      SEQ_W-1:0]      gap_out_seq;
  logic                             gap_leaves_partial;

  logic                             store_low;
  logic      [   FE_LANES-1:0][7:0] store_low_q;
  logic                             ram_we;
  logic      [ RAM_ADDR_W-1:0]      ram_waddr;
  logic      [     PAIR_W-1:0]      ram_wdata;
  logic                             ram_re;
  logic      [ RAM_ADDR_W-1:0]      ram_raddr;
  logic      [     PAIR_W-1:0]      ram_rdata;
  logic      [     WORD_W-1:0]      ram_half;
  logic                             s1_load;
  logic                             s1_valid_q;
  work_t                            s1_work;
  work_t                            s1_work_q;
  logic      [WAIT_STAGES-1:0]      wait_valid_q;
  work_t     [WAIT_STAGES-1:0]      wait_work_q;
  work_t                            read_work;
  logic      [    LEVEL_W-1:0]      inflight_q;
  logic                             even_valid_q;
  work_t                            even_work_q;
  logic      [   FE_LANES-1:0][7:0] even_sample_q;
  logic                             s2_valid_q;
  prod_t                            s2_prod;
  prod_t                            s2_prod_q;
  dec_beat_t                        out_beat;
  logic                             fifo_in_ready;
  logic      [    LEVEL_W-1:0]      fifo_level;
  logic                             fifo_full;
  logic                             fifo_empty;
  logic                             fifo_unused;

  // Decode the offered beat
  assign in_desc = src_dec_beat.desc;
  assign in_is_spectrum = src_dec_beat.is_desc && (in_desc.kind == FE_SPECTRUM);
  assign in_is_gap = src_dec_beat.is_desc && (in_desc.kind == FE_GAP);
  assign in_is_resync = src_dec_beat.is_desc && (in_desc.kind == FE_RESYNC);
  assign in_odd = in_desc.seq[0];
  assign in_partial_live = partial_valid_q[in_desc.beam] && !partial_zero_q[in_desc.beam];

  // A gap that starts on an odd sample completes a stored even sample. A pair
  // that holds data leaves first as a spectrum, then the gap without that sample.
  assign needs_flush = (mode_q == MODE_DESC) && src_dec_valid && in_is_gap && in_odd &&
                       in_partial_live && !flush_done_q;

  // Reserve a FIFO entry for every beat that can leave the stage
  assign credit_ok = (CREDIT_W'(fifo_level) + CREDIT_W'(inflight_q)) < CREDIT_W'(OUT_DEPTH);

  assign dec_src_ready = credit_ok && (mode_q != MODE_FLUSH) && !needs_flush;
  assign take = src_dec_valid && dec_src_ready;
  assign flush_step = (mode_q == MODE_FLUSH) && credit_ok;
  assign flush_last = flush_step && flush_desc_sent_q && (beat_q == LAST_BEAT);

  // Count the decimated samples a gap completes
  always_comb begin
    if (flush_done_q) begin
      gap_out_seq   = pass_wrap((in_desc.seq >> 1) + SEQ_W'(1), PASS_W'(OUT_PASS));
      gap_out_count = (in_desc.count - ONE_SAMPLE) >> 1;
    end else begin
      gap_out_seq   = in_desc.seq >> 1;
      gap_out_count = (in_desc.count + GAP_W'(in_odd)) >> 1;
    end
  end

  assign gap_leaves_partial = in_desc.seq[0] ^ in_desc.count[0];

  // Track the item in progress
  assign beat_step = take && !src_dec_beat.is_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_DESC;
    end else if (ctrl_all_clear) begin
      mode_q <= MODE_DESC;
    end else if (needs_flush) begin
      mode_q <= MODE_FLUSH;
    end else if (flush_last) begin
      mode_q <= MODE_DESC;
    end else if (take && in_is_spectrum) begin
      mode_q <= in_odd ? MODE_COMBINE : MODE_STORE;
    end else if (beat_step && src_dec_beat.last) begin
      mode_q <= MODE_DESC;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_q <= '0;
      partner_zero_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      beam_q <= '0;
      partner_zero_q <= 1'b0;
    end else if ((take && in_is_spectrum) || needs_flush) begin
      beam_q <= in_desc.beam;
      partner_zero_q <= !in_partial_live;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (ctrl_all_clear || (take && src_dec_beat.is_desc) || needs_flush) begin
      beat_q <= '0;
    end else if (beat_step || (flush_step && flush_desc_sent_q)) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_desc_sent_q <= 1'b0;
    end else if (ctrl_all_clear || needs_flush || flush_last) begin
      flush_desc_sent_q <= 1'b0;
    end else if (flush_step) begin
      flush_desc_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else if (ctrl_all_clear || take) begin
      flush_done_q <= 1'b0;
    end else if (flush_last) begin
      flush_done_q <= 1'b1;
    end
  end

  // Keep one partial flag pair per beam
  assign beam_update = take && src_dec_beat.is_desc;

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_partial
    logic hit;

    assign hit = beam_update && (in_desc.beam == BEAM_W'(beam));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partial_valid_q[beam] <= 1'b0;
        partial_zero_q[beam]  <= 1'b0;
      end else if (ctrl_all_clear) begin
        partial_valid_q[beam] <= 1'b0;
        partial_zero_q[beam]  <= 1'b0;
      end else if (flush_last && (beam_q == BEAM_W'(beam))) begin
        partial_valid_q[beam] <= 1'b0;
      end else if (hit) begin
        case (in_desc.kind)
          FE_SPECTRUM: begin
            partial_valid_q[beam] <= !in_odd;
            partial_zero_q[beam]  <= 1'b0;
          end
          FE_GAP: begin
            partial_valid_q[beam] <= gap_leaves_partial;
            partial_zero_q[beam]  <= 1'b1;
          end
          default: begin
            partial_valid_q[beam] <= 1'b0;
            partial_zero_q[beam]  <= 1'b0;
          end
        endcase
      end
    end
  end

  // Check the beat count
  if ((FE_BEATS < 4) || (FE_BEATS % 2 != 0)) begin : g_beats_check
    $error("mfrb_decim_pass stores beats in pairs and needs an even count of at least four");
  end

  // Hold the even beat of each stored pair
  // The macros have no write mask, so two beats of the even sample are
  // written together as one 64-bit word, which halves the macro count.
  assign store_low = beat_step && (mode_q == MODE_STORE) && !beat_q[0];

  always_ff @(posedge clk) begin
    if (store_low) begin
      store_low_q <= src_dec_beat.sample;
    end
  end

  // Store even samples and fetch them for the odd ones
  assign ram_we = beat_step && (mode_q == MODE_STORE) && beat_q[0];
  assign ram_waddr = RAM_ADDR_W'({beam_q, beat_q[FE_BEAT_W-1:1]});
  assign ram_wdata = {src_dec_beat.sample, store_low_q};
  assign ram_re = (beat_step && (mode_q == MODE_COMBINE)) || (flush_step && flush_desc_sent_q);
  assign ram_raddr = RAM_ADDR_W'({beam_q, beat_q[FE_BEAT_W-1:1]});

  // The wait stages below take up the read latency, which the wrapper checks
  mfrb_ram_1r1w #(
    .DEPTH           (RAM_DEPTH),
    .WIDTH           (PAIR_W),
    .PIPELINED       (1'b1),
    .EXPECTED_LATENCY(READ_LATENCY)
  ) u_partial_ram (
    .clk  (clk),
    .re   (ram_re),
    .raddr(ram_raddr),
    .rdata(ram_rdata),
    .we   (ram_we),
    .waddr(ram_waddr),
    .wdata(ram_wdata)
  );

  // Form the beat that enters the arithmetic
  always_comb begin
    s1_load = 1'b0;
    s1_work = '0;
    if (flush_step) begin
      s1_load = 1'b1;
      s1_work.is_desc = !flush_desc_sent_q;
      s1_work.last = flush_desc_sent_q && (beat_q == LAST_BEAT);
      s1_work.partner_zero = 1'b0;
      s1_work.uses_ram = flush_desc_sent_q;
      s1_work.upper = beat_q[0];
      if (!flush_desc_sent_q) begin
        s1_work.desc.kind  = FE_SPECTRUM;
        s1_work.desc.beam  = beam_q;
        s1_work.desc.seq   = in_desc.seq >> 1;
        s1_work.desc.count = ONE_SAMPLE;
        s1_work.desc.flags = in_desc.flags;
      end
    end else if (take) begin
      if (in_is_spectrum && in_odd) begin
        s1_load = 1'b1;
        s1_work.is_desc = 1'b1;
        s1_work.desc = in_desc;
        s1_work.desc.seq = in_desc.seq >> 1;
        s1_work.desc.count = ONE_SAMPLE;
      end else if (in_is_gap && (gap_out_count != '0)) begin
        s1_load = 1'b1;
        s1_work.is_desc = 1'b1;
        s1_work.last = 1'b1;
        s1_work.desc = in_desc;
        s1_work.desc.seq = gap_out_seq;
        s1_work.desc.count = gap_out_count;
      end else if (in_is_resync) begin
        s1_load = 1'b1;
        s1_work.is_desc = 1'b1;
        s1_work.last = 1'b1;
        s1_work.desc = in_desc;
        s1_work.desc.seq = in_desc.seq >> 1;
      end else if (!src_dec_beat.is_desc && (mode_q == MODE_COMBINE)) begin
        s1_load = 1'b1;
        s1_work.last = src_dec_beat.last;
        s1_work.partner_zero = partner_zero_q;
        s1_work.uses_ram = 1'b1;
        s1_work.upper = beat_q[0];
        s1_work.sample = src_dec_beat.sample;
      end
    end
  end

  // Stage 1 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s1_valid_q <= 1'b0;
    end else if (s1_valid_q || s1_load) begin
      s1_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_work_q <= s1_work;
    end
  end

  // Wait for the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      wait_valid_q <= '0;
    end else if ((|wait_valid_q) || s1_valid_q) begin
      wait_valid_q <= {wait_valid_q[WAIT_STAGES-2:0], s1_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      wait_work_q[0] <= s1_work_q;
    end
  end

  for (genvar stage = 1; stage < WAIT_STAGES; stage++) begin : g_wait
    always_ff @(posedge clk) begin
      if (wait_valid_q[stage-1]) begin
        wait_work_q[stage] <= wait_work_q[stage-1];
      end
    end
  end

  assign read_work = wait_work_q[WAIT_STAGES-1];

  // Count the beats between the input and the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (ctrl_all_clear) begin
      inflight_q <= '0;
    end else if (s1_load || s2_valid_q) begin
      inflight_q <= inflight_q + LEVEL_W'(s1_load) - LEVEL_W'(s2_valid_q);
    end
  end

  // Register the even sample straight from the RAM
  assign ram_half = read_work.upper ? ram_rdata[PAIR_W-1:WORD_W] : ram_rdata[WORD_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      even_valid_q <= 1'b0;
    end else if (even_valid_q || wait_valid_q[WAIT_STAGES-1]) begin
      even_valid_q <= wait_valid_q[WAIT_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid_q[WAIT_STAGES-1]) begin
      even_work_q   <= read_work;
      even_sample_q <= (read_work.uses_ram && !read_work.partner_zero) ? ram_half : '0;
    end
  end

  // The partner and RAM flags have done their work in the even stage
  logic even_unused;
  assign even_unused = even_work_q.partner_zero || even_work_q.uses_ram || even_work_q.upper;

  // Add the pair and scale by 181
  always_comb begin
    s2_prod.is_desc = even_work_q.is_desc;
    s2_prod.last = even_work_q.last;
    s2_prod.desc = even_work_q.desc;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      logic signed [PROD_W-1:0] even_sample;
      logic signed [PROD_W-1:0] odd_sample;
      logic signed [PROD_W-1:0] pair_sum;

      even_sample = PROD_W'($signed(even_sample_q[lane]));
      odd_sample = PROD_W'($signed(even_work_q.sample[lane]));
      pair_sum = even_sample + odd_sample;
      s2_prod.scaled[lane] = pair_sum * DEC_GAIN;
    end
  end

  // Stage 2 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      s2_valid_q <= 1'b0;
    end else if (s2_valid_q || even_valid_q) begin
      s2_valid_q <= even_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (even_valid_q) begin
      s2_prod_q <= s2_prod;
    end
  end

  // Round, shift and saturate
  always_comb begin
    out_beat.is_desc = s2_prod_q.is_desc;
    out_beat.last = s2_prod_q.last;
    out_beat.pass = PASS_W'(OUT_PASS);
    out_beat.desc = s2_prod_q.desc;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      logic signed [PROD_W-1:0] rounded;

      rounded = ($signed(s2_prod_q.scaled[lane]) + DEC_ROUND) >>> ROUND_SHIFT;
      if (rounded > SAT_MAX) begin
        out_beat.sample[lane] = SAT_MAX[7:0];
      end else if (rounded < SAT_MIN) begin
        out_beat.sample[lane] = SAT_MIN[7:0];
      end else begin
        out_beat.sample[lane] = rounded[7:0];
      end
    end
  end

  // Output FIFO
  mfrb_fifo #(
    .WIDTH($bits(dec_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s2_valid_q),
    .in_ready (fifo_in_ready),
    .in_data  (out_beat),
    .out_valid(dec_dst_valid),
    .out_ready(dst_dec_ready),
    .out_data (dec_dst_beat),
    .level    (fifo_level),
    .full     (fifo_full),
    .empty    (fifo_empty)
  );

  // The credit count keeps the FIFO from filling, and the input pass is implied
  assign fifo_unused   = fifo_in_ready || fifo_full || (|src_dec_beat.pass);
  assign dec_ctrl_idle = fifo_empty && (inflight_q == '0) && (mode_q == MODE_DESC);

endmodule
