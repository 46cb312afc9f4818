// Ring writer input of one pass

module mfrb_ring_pack
  import mfrb_pkg::*;
#(
  parameter int unsigned PASS        = 0,
  parameter int unsigned SPEC_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   ctrl_all_clear,
  input  logic                                   wr_pack_drop,
  input  logic                                   dec_rw_valid,
  input  dec_beat_t                              dec_rw_beat,
  output logic                                   rw_dec_ready,
  input  logic      [  NUM_BEAMS-1:0][GAP_W-1:0] trk_pack_gap_room,
  input  logic      [  NUM_BEAMS-1:0]            trk_pack_quiet,
  input  logic      [  NUM_BEAMS-1:0]            trk_pack_queued,
  input  logic      [  NUM_BEAMS-1:0]            trk_pack_hold,
  input  logic                                   gapq_pack_room,
  output logic                                   pack_trk_resync,
  output logic                                   pack_trk_live,
  output logic                                   pack_trk_gap,
  output logic                                   pack_trk_queue,
  output logic      [     BEAM_W-1:0]            pack_trk_beam,
  output logic      [      SEQ_W-1:0]            pack_trk_seq,
  output logic      [      SEQ_W-1:0]            pack_trk_next,
  output logic      [      GAP_W-1:0]            pack_trk_count,
  output logic                                   pack_trk_cancel,
  output logic      [     BEAM_W-1:0]            pack_trk_cancel_beam,
  output logic                                   pack_iss_sample,
  output logic                                   pack_iss_valid,
  output logic      [ AXI_DATA_W-1:0]            pack_iss_data,
  output logic      [     BEAM_W-1:0]            pack_iss_beam,
  output logic      [      SEQ_W-1:0]            pack_iss_seq,
  output logic      [SPEC_BEAT_W-1:0]            pack_iss_index,
  output logic                                   pack_iss_last,
  input  logic                                   iss_pack_pop,
  output logic                                   pack_wr_take,
  output fe_desc_t                               pack_wr_desc,
  output logic                                   pack_wr_buffered,
  output logic                                   pack_wr_idle
);

  localparam int unsigned LANE_BYTES = FE_LANES;
  localparam int unsigned WORD_BEATS = MEM_BEAT_BYTES / LANE_BYTES;
  localparam int unsigned WORD_BEAT_W = $clog2(WORD_BEATS);
  localparam int unsigned LANE_W = LANE_BYTES * 8;
  localparam int unsigned FIFO_DEPTH = 2 * SPEC_BEATS;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SAMPLES_W = 2;
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_DEPTH + 1);
  localparam logic [WORD_BEAT_W-1:0] WORD_LAST = WORD_BEAT_W'(WORD_BEATS - 1);
  localparam logic [SPEC_BEAT_W-1:0] SPEC_LAST = SPEC_BEAT_W'(SPEC_BEATS - 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] seq;
    logic [SPEC_BEAT_W-1:0] index;
    logic last;
  } pack_entry_t;

  typedef struct packed {
    logic is_desc;
    logic last;
    fe_kind_e kind;
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] seq;
    logic [GAP_W-1:0] count;
    logic [FE_LANES-1:0][7:0] sample;
  } buffer_entry_t;

  buffer_entry_t                                  buffer_in;
  buffer_entry_t                                  buffer_out;
  logic                                           buffer_valid;
  logic                                           buffer_ready;
  logic          [BUFFER_LEVEL_W-1:0]             buffer_level;
  logic                                           buffer_full;
  logic                                           buffer_empty;

  fe_desc_t                                       in_desc;
  logic                                           in_spectrum;
  logic                                           in_gap;
  logic                                           in_resync;
  logic                                           in_data;
  logic                                           gap_fits;
  logic                                           gap_queue;
  logic                                           gap_ok;
  logic                                           resync_ok;
  logic                                           settled;
  logic                                           live_ok;
  logic                                           take;
  logic                                           event_load;
  logic          [   WORD_BEAT_W-1:0]             lane_index;
  logic          [   SPEC_BEAT_W-1:0]             word_index;
  logic                                           word_done;
  logic                                           push;
  logic                                           push_last;
  logic                                           pop;
  logic                                           pop_last;

  logic                                           data_phase_q;
  logic          [     FE_BEAT_W-1:0]             fe_count_q;
  logic          [        BEAM_W-1:0]             beam_q;
  logic          [         SEQ_W-1:0]             seq_q;
  logic          [    WORD_BEATS-1:0][LANE_W-1:0] word_q;
  logic          [     SAMPLES_W-1:0]             samples_q;

  logic                                           event_resync_q;
  logic                                           event_live_q;
  logic                                           event_gap_q;
  logic                                           event_queue_q;
  logic          [        BEAM_W-1:0]             event_beam_q;
  logic          [         SEQ_W-1:0]             event_seq_q;
  logic          [         SEQ_W-1:0]             event_next_q;
  logic          [         GAP_W-1:0]             event_count_q;
  logic                                           event_settle_q;

  pack_entry_t                                    fifo_in;
  pack_entry_t                                    fifo_out;
  logic                                           fifo_in_ready;
  logic                                           fifo_out_valid;
  logic                                           fifo_out_ready;
  logic          [  FIFO_LEVEL_W-1:0]             fifo_level;
  logic                                           fifo_full;
  logic                                           fifo_empty;
  logic                                           fifo_unused;

  // Register the offered beats in a two-entry buffer. rw_dec_ready comes
  // from its register and the beat only enters flops, so the decimators can
  // deliver it late in the cycle.
  assign buffer_in.is_desc = dec_rw_beat.is_desc;
  assign buffer_in.last = dec_rw_beat.last;
  assign buffer_in.kind = dec_rw_beat.desc.kind;
  assign buffer_in.beam = dec_rw_beat.desc.beam;
  assign buffer_in.seq = dec_rw_beat.desc.seq;
  assign buffer_in.count = dec_rw_beat.desc.count;
  assign buffer_in.sample = dec_rw_beat.sample;

  mfrb_fifo #(
    .WIDTH($bits(buffer_entry_t)),
    .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dec_rw_valid),
    .in_ready (rw_dec_ready),
    .in_data  (buffer_in),
    .out_valid(buffer_valid),
    .out_ready(buffer_ready),
    .out_data (buffer_out),
    .level    (buffer_level),
    .full     (buffer_full),
    .empty    (buffer_empty)
  );

  // Decode the buffered beat
  assign in_desc.kind = buffer_out.kind;
  assign in_desc.beam = buffer_out.beam;
  assign in_desc.seq = buffer_out.seq;
  assign in_desc.count = buffer_out.count;
  assign in_desc.flags = '0;
  assign in_spectrum = buffer_valid && buffer_out.is_desc && (in_desc.kind == FE_SPECTRUM);
  assign in_gap = buffer_valid && buffer_out.is_desc && (in_desc.kind == FE_GAP);
  assign in_resync = buffer_valid && buffer_out.is_desc && (in_desc.kind == FE_RESYNC);
  assign in_data = buffer_valid && !buffer_out.is_desc;

  // A gap or resync waits until every earlier beat of this pass has left, so
  // the fill and the new epoch are ordered behind the live writes before them.
  // A gap that its beam has no room for goes to the overflow queue, and so
  // does every later gap of the beam while it has entries there. Such a gap
  // waits only while the queue is full.
  assign settled = !event_gap_q && !event_resync_q && !event_live_q && !event_settle_q;
  assign gap_fits = in_desc.count <= trk_pack_gap_room[in_desc.beam];
  assign gap_queue = !gap_fits || trk_pack_queued[in_desc.beam];
  assign gap_ok = fifo_empty && settled && (!gap_queue || gapq_pack_room);
  assign resync_ok = fifo_empty && settled && trk_pack_quiet[in_desc.beam];

  // A spectrum waits while its write would run too far ahead of the floor of
  // its beam, which happens only while fills run far behind. It also waits
  // for the trackers to see the previous item, because the hold flag is
  // worked out for the sample after it.
  assign live_ok = settled && !trk_pack_hold[in_desc.beam];

  // Accept the beat
  assign lane_index = fe_count_q[WORD_BEAT_W-1:0];
  if (SPEC_BEATS > 1) begin : g_multi_word
    assign word_index = fe_count_q[FE_BEAT_W-1:WORD_BEAT_W];
  end else begin : g_single_word
    assign word_index = '0;
  end
  assign word_done = lane_index == WORD_LAST;

  always_comb begin
    if (wr_pack_drop) begin
      buffer_ready = 1'b1;
    end else if (!buffer_out.is_desc) begin
      buffer_ready = !word_done || fifo_in_ready;
    end else if (in_desc.kind == FE_GAP) begin
      buffer_ready = gap_ok;
    end else if (in_desc.kind == FE_RESYNC) begin
      buffer_ready = resync_ok;
    end else if (in_desc.kind == FE_SPECTRUM) begin
      buffer_ready = live_ok;
    end else begin
      buffer_ready = 1'b1;
    end
  end

  assign take = buffer_valid && buffer_ready && !wr_pack_drop;

  // Cancel the fills and queued gaps of a beam for its resync
  assign pack_trk_cancel = in_resync && !wr_pack_drop && !trk_pack_quiet[in_desc.beam];
  assign pack_trk_cancel_beam = in_desc.beam;

  // Follow the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_phase_q <= 1'b0;
      fe_count_q   <= '0;
    end else if (ctrl_all_clear) begin
      data_phase_q <= 1'b0;
      fe_count_q   <= '0;
    end else if (take) begin
      if (buffer_out.is_desc) begin
        data_phase_q <= in_desc.kind == FE_SPECTRUM;
        fe_count_q   <= '0;
      end else begin
        data_phase_q <= !buffer_out.last;
        fe_count_q   <= fe_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_q <= '0;
      seq_q  <= '0;
    end else if (ctrl_all_clear) begin
      beam_q <= '0;
      seq_q  <= '0;
    end else if (take && in_spectrum) begin
      beam_q <= in_desc.beam;
      seq_q  <= in_desc.seq;
    end
  end

  // Gather four channels a beat into a memory word
  always_ff @(posedge clk) begin
    if (take && in_data) begin
      word_q[lane_index] <= buffer_out.sample;
    end
  end

  always_comb begin
    fifo_in.data = word_q;
    fifo_in.data[lane_index*LANE_W+:LANE_W] = buffer_out.sample;
    fifo_in.beam = beam_q;
    fifo_in.seq = seq_q;
    fifo_in.index = word_index;
    fifo_in.last = word_index == SPEC_LAST;
  end

  assign push = take && in_data && word_done;
  assign push_last = push && fifo_in.last;

  // Hold up to two samples
  if (FIFO_DEPTH > 4) begin : g_ram_fifo
    mfrb_fifo_ram #(
      .WIDTH($bits(pack_entry_t)),
      .DEPTH(FIFO_DEPTH)
    ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .level    (fifo_level),
      .full     (fifo_full),
      .empty    (fifo_empty)
    );
  end else begin : g_flop_fifo
    mfrb_fifo #(
      .WIDTH($bits(pack_entry_t)),
      .DEPTH(FIFO_DEPTH)
    ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .level    (fifo_level),
      .full     (fifo_full),
      .empty    (fifo_empty)
    );
  end

  // Drain the FIFO without writing while halted
  assign fifo_out_ready = iss_pack_pop || wr_pack_drop;
  assign pop = fifo_out_valid && fifo_out_ready;
  assign pop_last = pop && fifo_out.last;

  // Count whole samples waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q <= '0;
    end else if (ctrl_all_clear) begin
      samples_q <= '0;
    end else if (push_last != pop_last) begin
      samples_q <= push_last ? samples_q + 1'b1 : samples_q - 1'b1;
    end
  end

  assign pack_iss_sample = samples_q != '0;
  assign pack_iss_valid = fifo_out_valid;
  assign pack_iss_data = fifo_out.data;
  assign pack_iss_beam = fifo_out.beam;
  assign pack_iss_seq = fifo_out.seq;
  assign pack_iss_index = fifo_out.index;
  assign pack_iss_last = fifo_out.last;

  // Register the position events
  assign event_load = take && buffer_out.is_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_resync_q <= 1'b0;
      event_live_q <= 1'b0;
      event_gap_q <= 1'b0;
      event_queue_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      event_resync_q <= 1'b0;
      event_live_q <= 1'b0;
      event_gap_q <= 1'b0;
      event_queue_q <= 1'b0;
    end else if (event_load || event_resync_q || event_live_q || event_gap_q) begin
      event_resync_q <= event_load && (in_desc.kind == FE_RESYNC);
      event_live_q <= event_load && (in_desc.kind == FE_SPECTRUM);
      event_gap_q <= event_load && (in_desc.kind == FE_GAP);
      event_queue_q <= take && in_gap && gap_queue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_beam_q  <= '0;
      event_seq_q   <= '0;
      event_next_q  <= '0;
      event_count_q <= '0;
    end else if (ctrl_all_clear) begin
      event_beam_q  <= '0;
      event_seq_q   <= '0;
      event_next_q  <= '0;
      event_count_q <= '0;
    end else if (event_load) begin
      event_beam_q <= in_desc.beam;
      event_seq_q <= in_desc.seq;
      event_next_q <= pass_wrap(
          (in_desc.kind == FE_GAP) ? in_desc.seq + SEQ_W'(in_desc.count) : in_desc.seq + 1'b1,
          PASS_W'(PASS)
      );
      event_count_q <= in_desc.count;
    end
  end

  // Hold the next gap or resync for one more cycle after an item, because
  // the trackers offer their gap room and flags from registers that see the
  // item a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_settle_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      event_settle_q <= 1'b0;
    end else if (event_settle_q || event_resync_q || event_live_q || event_gap_q) begin
      event_settle_q <= event_resync_q || event_live_q || event_gap_q;
    end
  end

  assign pack_trk_resync = event_resync_q;
  assign pack_trk_live = event_live_q;
  assign pack_trk_gap = event_gap_q;
  assign pack_trk_queue = event_queue_q;
  assign pack_trk_beam = event_beam_q;
  assign pack_trk_seq = event_seq_q;
  assign pack_trk_next = event_next_q;
  assign pack_trk_count = event_count_q;

  // Show the taken descriptors to the checker
  assign pack_wr_take = event_load;
  assign pack_wr_desc = in_desc;

  assign fifo_unused = fifo_full || (|fifo_level) || buffer_full || (|buffer_level) ||
                       (|dec_rw_beat.pass) || (|dec_rw_beat.desc.flags);

  assign pack_wr_buffered = !buffer_empty;
  assign pack_wr_idle = fifo_empty && !data_phase_q && (samples_q == '0) &&
                        !event_resync_q && !event_live_q && !event_gap_q;

endmodule
