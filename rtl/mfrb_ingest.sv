// Input stream ingest

module mfrb_ingest
  import mfrb_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              ctrl_all_halt,
  input  logic                              ctrl_all_clear,
  input  logic        [      IN_DATA_W-1:0] s_axis_tdata,
  input  logic                              s_axis_tvalid,
  output logic                              s_axis_tready,
  input  logic                              s_axis_tlast,
  output logic                              ing_rfi_valid,
  output ing_item_t                         ing_rfi_item,
  input  logic                              rfi_ing_ready,
  output logic                              ing_out_resync_valid,
  output rec_resync_t                       ing_out_resync,
  input  logic                              out_ing_resync_ready,
  output ing_event_t                        ing_ctrl_event,
  output logic        [          SEQ_W-1:0] ing_ctrl_newest_seq,
  output logic                              ing_ctrl_newest_valid,
  output logic        [      NUM_BEAMS-1:0] ing_ctrl_started,
  output logic        [      NUM_BEAMS-1:0] ing_ctrl_lost,
  output logic        [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_level,
  output logic        [IN_FIFO_LEVEL_W-1:0] ing_ctrl_fifo_hwm,
  input  logic                              ctrl_ing_hwm_clear,
  input  logic        [                7:0] ctrl_ing_beam_sel,
  output logic        [          SEQ_W-1:0] ing_ctrl_beam_exp,
  output logic                              ing_ctrl_beam_started,
  output logic                              ing_ctrl_beam_lost,
  output logic                              ing_ctrl_beam_held,
  input  logic                              ctrl_ing_enable,
  input  logic        [               10:0] ctrl_ing_lag_limit,
  input  logic                              ctrl_ing_commit_hold,
  output logic                              ing_ctrl_commit_ack,
  output logic                              ing_ctrl_idle
);

  localparam int unsigned RESYNC_DEPTH = 16;
  localparam int unsigned RESYNC_LEVEL_W = $clog2(RESYNC_DEPTH + 1);
  localparam logic [RESYNC_LEVEL_W-1:0] RESYNC_FULL = RESYNC_LEVEL_W'(RESYNC_DEPTH);

  typedef struct packed {
    logic [SEQ_W-1:0] exp;
    logic started;
    logic lost;
    logic held;
  } beam_view_t;

  logic                                         skid_hdr_valid;
  logic        [      IN_DATA_W-1:0]            skid_hdr_data;
  logic                                         skid_hdr_last;
  logic                                         skid_hdr_hold;
  logic                                         hdr_skid_ready;
  logic                                         skid_idle;
  logic                                         seq_hdr_idle;
  logic                                         seq_hdr_open;
  logic                                         seq_hdr_write;
  logic                                         seq_room_wait;
  logic                                         hdr_seq_valid;
  logic        [         BEAM_W-1:0]            hdr_seq_beam;
  logic        [          SEQ_W-1:0]            hdr_seq_number;
  logic        [        UFLAG_W-1:0]            hdr_seq_flags;
  logic                                         hdr_seq_end;
  logic                                         hdr_seq_end_ok;
  logic                                         hdr_fifo_valid;
  in_fifo_t                                     hdr_fifo_entry;
  ing_event_t                                   hdr_event;
  logic                                         hdr_room_wait;
  logic                                         hdr_idle;
  logic                                         seq_fifo_valid;
  in_fifo_t                                     seq_fifo_entry;
  logic                                         seq_fifo_commit;
  logic                                         seq_fifo_rollback;
  logic                                         seq_resync_valid;
  rec_resync_t                                  seq_resync;
  ing_event_t                                   seq_event;
  logic        [          SEQ_W-1:0]            seq_newest;
  logic                                         seq_newest_valid;
  logic        [      NUM_BEAMS-1:0]            seq_started;
  logic        [      NUM_BEAMS-1:0]            seq_lost;
  logic        [      NUM_BEAMS-1:0]            seq_held;
  logic        [      NUM_BEAMS-1:0][SEQ_W-1:0] seq_exp;

  logic                                         fifo_wr_valid;
  in_fifo_t                                     fifo_wr_entry;
  in_fifo_t                                     fifo_rd_entry;
  logic        [IN_FIFO_LEVEL_W-1:0]            fifo_level;
  logic                                         resync_push;
  logic                                         resync_drop;
  logic        [ RESYNC_LEVEL_W-1:0]            resync_level;
  ing_event_t                                   event_next;
  logic                                         event_enable;
  logic                                         beam_sel_valid;
  logic        [         BEAM_W-1:0]            beam_sel;
  logic                                         idle;
  logic                                         commit_idle;

  logic        [IN_FIFO_LEVEL_W-1:0]            hwm_q;
  logic                                         ack_q;
  ing_event_t                                   event_q;
  beam_view_t                                   beam_view_next;
  beam_view_t                                   beam_view_q;

  // Buffer the input stream behind a registered ready
  mfrb_ingest_skid u_skid (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_all_halt       (ctrl_all_halt),
    .ctrl_ing_enable     (ctrl_ing_enable),
    .ctrl_ing_commit_hold(ctrl_ing_commit_hold),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tlast        (s_axis_tlast),
    .skid_hdr_valid      (skid_hdr_valid),
    .skid_hdr_data       (skid_hdr_data),
    .skid_hdr_last       (skid_hdr_last),
    .skid_hdr_hold       (skid_hdr_hold),
    .hdr_skid_ready      (hdr_skid_ready),
    .skid_idle           (skid_idle)
  );

  // Frame packets and check headers
  mfrb_ingest_hdr u_hdr (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_clear(ctrl_all_clear),
    .skid_hdr_valid(skid_hdr_valid),
    .skid_hdr_data (skid_hdr_data),
    .skid_hdr_last (skid_hdr_last),
    .skid_hdr_hold (skid_hdr_hold),
    .hdr_skid_ready(hdr_skid_ready),
    .fifo_level    (fifo_level),
    .seq_hdr_idle  (seq_hdr_idle),
    .seq_hdr_open  (seq_hdr_open),
    .seq_hdr_write (seq_hdr_write),
    .hdr_seq_valid (hdr_seq_valid),
    .hdr_seq_beam  (hdr_seq_beam),
    .hdr_seq_number(hdr_seq_number),
    .hdr_seq_flags (hdr_seq_flags),
    .hdr_seq_end   (hdr_seq_end),
    .hdr_seq_end_ok(hdr_seq_end_ok),
    .hdr_fifo_valid(hdr_fifo_valid),
    .hdr_fifo_entry(hdr_fifo_entry),
    .hdr_event     (hdr_event),
    .hdr_room_wait (hdr_room_wait),
    .hdr_idle      (hdr_idle)
  );

  // Apply the sequence rules and fill lagging beams
  mfrb_ingest_seq u_seq (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_clear    (ctrl_all_clear),
    .ctrl_ing_lag_limit(ctrl_ing_lag_limit),
    .fifo_level        (fifo_level),
    .hdr_seq_valid     (hdr_seq_valid),
    .hdr_seq_beam      (hdr_seq_beam),
    .hdr_seq_number    (hdr_seq_number),
    .hdr_seq_flags     (hdr_seq_flags),
    .hdr_seq_end       (hdr_seq_end),
    .hdr_seq_end_ok    (hdr_seq_end_ok),
    .seq_hdr_idle      (seq_hdr_idle),
    .seq_hdr_open      (seq_hdr_open),
    .seq_hdr_write     (seq_hdr_write),
    .seq_room_wait     (seq_room_wait),
    .seq_fifo_valid    (seq_fifo_valid),
    .seq_fifo_entry    (seq_fifo_entry),
    .seq_fifo_commit   (seq_fifo_commit),
    .seq_fifo_rollback (seq_fifo_rollback),
    .seq_resync_valid  (seq_resync_valid),
    .seq_resync        (seq_resync),
    .seq_event         (seq_event),
    .seq_newest        (seq_newest),
    .seq_newest_valid  (seq_newest_valid),
    .seq_started       (seq_started),
    .seq_lost          (seq_lost),
    .seq_held          (seq_held),
    .seq_exp           (seq_exp)
  );

  // Merge the FIFO writers, which never write in one cycle
  assign fifo_wr_valid = hdr_fifo_valid || seq_fifo_valid;
  assign fifo_wr_entry = hdr_fifo_valid ? hdr_fifo_entry : seq_fifo_entry;

  mfrb_ingest_fifo #(
    .WIDTH    ($bits(in_fifo_t)),
    .DEPTH    (IN_FIFO_DEPTH),
    .PIPELINED(1'b1)
  ) u_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (ctrl_all_clear),
    .wr_valid   (fifo_wr_valid),
    .wr_data    (fifo_wr_entry),
    .wr_commit  (seq_fifo_commit),
    .wr_rollback(seq_fifo_rollback),
    .rd_valid   (ing_rfi_valid),
    .rd_ready   (rfi_ing_ready),
    .rd_data    (fifo_rd_entry),
    .level      (fifo_level)
  );

  assign ing_rfi_item = ing_item_t'(fifo_rd_entry);

  // Queue resync records, dropping on a full queue
  assign resync_drop  = seq_resync_valid && (resync_level == RESYNC_FULL);
  assign resync_push  = seq_resync_valid && !resync_drop;

  mfrb_ingest_fifo #(
    .WIDTH($bits(rec_resync_t)),
    .DEPTH(RESYNC_DEPTH)
  ) u_resync_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (ctrl_all_clear),
    .wr_valid   (resync_push),
    .wr_data    (seq_resync),
    .wr_commit  (resync_push),
    .wr_rollback(1'b0),
    .rd_valid   (ing_out_resync_valid),
    .rd_ready   (out_ing_resync_ready),
    .rd_data    (ing_out_resync),
    .level      (resync_level)
  );

  // Register the events, with a stall counted while a full buffer waits for FIFO room
  always_comb begin
    event_next = hdr_event | seq_event;
    event_next.resync_drop = resync_drop;
    event_next.in_stall = s_axis_tvalid && !s_axis_tready && (hdr_room_wait || seq_room_wait);
  end

  assign event_enable = (event_next != '0) || (event_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (event_enable) begin
      event_q <= event_next;
    end
  end

  assign ing_ctrl_event = event_q;

  // Track the FIFO high-water mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwm_q <= '0;
    end else if (ctrl_ing_hwm_clear || (fifo_level > hwm_q)) begin
      hwm_q <= fifo_level;
    end
  end

  assign ing_ctrl_fifo_level = fifo_level;
  assign ing_ctrl_fifo_hwm = hwm_q;

  // Acknowledge a commit once no header is in flight
  // A header that arrives during the hold waits in the input buffer, so the
  // unit is still idle in the cycle after the registered acknowledge was formed.
  assign idle = seq_hdr_idle && hdr_idle && skid_idle;
  assign commit_idle = seq_hdr_idle && hdr_idle && (skid_idle || skid_hdr_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else if (ctrl_ing_commit_hold || ack_q) begin
      ack_q <= ctrl_ing_commit_hold && commit_idle;
    end
  end

  assign ing_ctrl_commit_ack = ack_q && ctrl_ing_commit_hold;
  assign ing_ctrl_idle = idle;

  // Show the selected beam
  assign beam_sel_valid = 32'(ctrl_ing_beam_sel) < NUM_BEAMS;
  assign beam_sel = ctrl_ing_beam_sel[BEAM_W-1:0];

  always_comb begin
    beam_view_next = '0;
    if (beam_sel_valid) begin
      beam_view_next.exp = seq_exp[beam_sel];
      beam_view_next.started = seq_started[beam_sel];
      beam_view_next.lost = seq_lost[beam_sel];
      beam_view_next.held = seq_held[beam_sel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_view_q <= '0;
    end else if (beam_view_next != beam_view_q) begin
      beam_view_q <= beam_view_next;
    end
  end

  assign ing_ctrl_beam_exp = beam_view_q.exp;
  assign ing_ctrl_beam_started = beam_view_q.started;
  assign ing_ctrl_beam_lost = beam_view_q.lost;
  assign ing_ctrl_beam_held = beam_view_q.held;

  assign ing_ctrl_newest_seq = seq_newest;
  assign ing_ctrl_newest_valid = seq_newest_valid;
  assign ing_ctrl_started = seq_started;
  assign ing_ctrl_lost = seq_lost;

endmodule
