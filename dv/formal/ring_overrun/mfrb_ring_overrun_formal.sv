// Ring overrun flag proof

module mfrb_ring_overrun_formal #(
  parameter int unsigned POS_W  = 6,
  parameter int unsigned CNT_W  = 3,
  parameter int unsigned FILL_W = 3
) (
  input logic              clk,
  input logic              rst_n,
  input logic              clear,
  input logic              resync,
  input logic              live,
  input logic              gap,
  input logic [ POS_W-1:0] seq,
  input logic [ POS_W-1:0] next,
  input logic [FILL_W-1:0] count,
  input logic              cancel,
  input logic              fill_take,
  input logic              issue_first,
  input logic [ POS_W-1:0] issue_cand,
  input logic              done,
  input logic              done_live,
  input logic [ POS_W-1:0] done_next,
  input logic              reader_valid,
  input logic [ POS_W-1:0] reader_oldest
);

  localparam int unsigned HALF = 1 << (POS_W - 1);

  logic              started;
  logic              generation;
  logic [ POS_W-1:0] epoch;
  logic [ POS_W-1:0] durable;
  logic [ POS_W-1:0] valid_from;
  logic              fill_active;
  logic              fill_cancel;
  logic [FILL_W-1:0] fill_left;
  logic [ POS_W-1:0] fill_hi;
  logic              quiet;
  logic              overrun;

  logic              past_valid_q;
  logic              moved_guard_q;
  logic [ POS_W-1:0] valid_from_q;
  logic              expect_q;
  logic              raised_now;
  logic [ POS_W-1:0] ahead;
  logic [ POS_W-1:0] cand_ahead;
  logic              raise;

  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
  end

  // Start in reset. The packer resyncs only with nothing in flight.
  always_comb begin
    if (!past_valid_q) assume (!rst_n);
    assume (!(resync && issue_first));
  end

  // Raise valid_from only for a candidate above it, as the issue stage does
  assign cand_ahead = issue_cand - valid_from;
  assign raise = issue_first && (cand_ahead != '0) && (32'(cand_ahead) < HALF);

  mfrb_ring_track #(
    .POS_W (POS_W),
    .CNT_W (CNT_W),
    .FILL_W(FILL_W)
  ) u_track (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_clear     (clear),
    .pack_trk_resync    (resync),
    .pack_trk_live      (live),
    .pack_trk_gap       (gap),
    .pack_trk_queue     (1'b0),
    .pack_trk_seq       (seq),
    .pack_trk_next      (next),
    .pack_trk_count     (count),
    .pack_trk_cancel    (cancel),
    .gapq_trk_take      (1'b0),
    .gapq_trk_seq       ('0),
    .gapq_trk_next      ('0),
    .gapq_trk_count     ('0),
    .fill_trk_take      (fill_take),
    .iss_trk_raise      (raise),
    .iss_trk_cand       (issue_cand),
    .cmp_trk_done       (done),
    .cmp_trk_live       (done_live),
    .cmp_trk_next       (done_next),
    .rd_trk_oldest_valid(reader_valid),
    .rd_trk_oldest      (reader_oldest),
    .wr_trk_floor       (durable),
    .trk_started        (started),
    .trk_generation     (generation),
    .trk_epoch          (epoch),
    .trk_durable        (durable),
    .trk_valid_from     (valid_from),
    .trk_fill_active    (fill_active),
    .trk_fill_cancel    (fill_cancel),
    .trk_fill_left      (fill_left),
    .trk_fill_hi        (fill_hi),
    .trk_quiet          (quiet),
    .trk_overrun        (overrun)
  );

  // Raise seen as a move of valid_from that no resync or clear made
  assign raised_now = moved_guard_q && (valid_from != valid_from_q);
  assign ahead = valid_from - reader_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_guard_q <= 1'b0;
      valid_from_q <= '0;
      expect_q <= 1'b0;
    end else begin
      moved_guard_q <= !resync && !clear;
      valid_from_q <= valid_from;
      expect_q <= raised_now && !clear && reader_valid && (ahead != '0) && (32'(ahead) < HALF);
    end
  end

  // The flag pulses once for every raise past the oldest sample a reader needs
  always_comb begin
    if (rst_n && past_valid_q) begin
      a_overrun : assert (overrun == expect_q);
    end
  end

  // Reach an overrun
  always_comb begin
    if (rst_n) begin
      c_overrun : cover (overrun);
    end
  end

endmodule
