// Per-beam record rate limiter

module mfrb_cq_rate
  import mfrb_pkg::*;
  import mfrb_cq_pkg::*;
#(
  parameter int unsigned PAYLOAD_W = 8
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 ctrl_all_clear,
  input  logic                 in_valid,
  input  logic [   BEAM_W-1:0] in_beam,
  input  logic [    SEQ_W-1:0] in_time,
  input  logic [   RATE_W-1:0] in_limit,
  input  logic [   RATE_W-1:0] in_window,
  input  logic [PAYLOAD_W-1:0] in_payload,
  input  logic                 in_beam_clear,
  input  logic [   BEAM_W-1:0] in_clear_beam,
  output logic                 out_pass,
  output logic [PAYLOAD_W-1:0] out_payload,
  output logic                 out_drop,
  output logic                 out_beam_clear,
  output logic [   BEAM_W-1:0] out_clear_beam,
  output logic                 rate_busy
);

  // A beam clear that arrives with a record of the same cycle applies after
  // that record, and it travels down the pipeline with it.

  localparam int unsigned DIFF_W = SEQ_W;

  typedef struct packed {
    logic                 valid;
    logic [BEAM_W-1:0]    beam;
    logic [SEQ_W-1:0]     time_seq;
    logic [RATE_W-1:0]    limit;
    logic [RATE_W-1:0]    window;
    logic [PAYLOAD_W-1:0] payload;
    logic                 clear;
    logic [BEAM_W-1:0]    clear_beam;
  } stage_t;

  stage_t                             s1_d;
  logic                               s1_enable;
  logic                               s2_enable;
  logic                               s2_same_beam;
  logic   [   DIFF_W-1:0]             diff_stored;
  logic   [   DIFF_W-1:0]             diff_previous;
  logic   [   DIFF_W-1:0]             s2_diff;
  logic                               s2_open;
  logic                               s2_expired;
  logic                               s2_pass_fresh;
  logic                               s2_pass_running;
  logic                               s2_pass;
  logic   [   RATE_W-1:0]             s2_count_running;
  logic   [   RATE_W-1:0]             s2_count_next;
  logic                               s2_reopen;

  stage_t                             s1_q;
  stage_t                             s2_q;
  logic   [   DIFF_W-1:0]             s2_diff_stored_q;
  logic   [   DIFF_W-1:0]             s2_diff_previous_q;
  logic                               s2_forward_q;
  logic   [NUM_BEAMS-1:0]             open_q;
  logic   [NUM_BEAMS-1:0][ SEQ_W-1:0] start_q;
  logic   [NUM_BEAMS-1:0][RATE_W-1:0] count_q;
  logic                               out_pass_q;
  logic   [PAYLOAD_W-1:0]             out_payload_q;
  logic                               out_drop_q;
  logic                               out_clear_q;
  logic   [   BEAM_W-1:0]             out_clear_beam_q;

  // Register the input
  always_comb begin
    s1_d.valid = in_valid;
    s1_d.beam = in_beam;
    s1_d.time_seq = in_time;
    s1_d.limit = in_limit;
    s1_d.window = in_window;
    s1_d.payload = in_payload;
    s1_d.clear = in_beam_clear;
    s1_d.clear_beam = in_clear_beam;
  end

  assign s1_enable = in_valid || in_beam_clear || s1_q.valid || s1_q.clear || ctrl_all_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else if (s1_enable) begin
      s1_q <= ctrl_all_clear ? '0 : s1_d;
    end
  end

  // Measure the time since the window start, stored and just decided
  assign diff_stored = s1_q.time_seq - start_q[s1_q.beam];
  assign diff_previous = s1_q.time_seq - s2_q.time_seq;

  // The stored start is one record late when the record ahead reopens the
  // same beam's window, so that record's time is used instead.
  assign s2_same_beam = s2_q.valid && (s2_q.beam == s1_q.beam);

  assign s2_enable = s1_q.valid || s1_q.clear || s2_q.valid || s2_q.clear || ctrl_all_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q <= '0;
      s2_forward_q <= 1'b0;
    end else if (s2_enable) begin
      s2_q <= ctrl_all_clear ? '0 : s1_q;
      s2_forward_q <= s2_same_beam && s2_reopen;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_enable) begin
      s2_diff_stored_q   <= diff_stored;
      s2_diff_previous_q <= diff_previous;
    end
  end

  // Decide the record against its beam's window. The window has RATE_W bits,
  // so the upper bits of a positive difference only need a test against zero.
  assign s2_diff = s2_forward_q ? s2_diff_previous_q : s2_diff_stored_q;
  assign s2_open = open_q[s2_q.beam];
  assign s2_expired = !s2_open || (!s2_diff[SEQ_W-1] &&
                                   ((s2_diff[SEQ_W-2:RATE_W] != '0) ||
                                    (s2_diff[RATE_W-1:0] >= s2_q.window)));
  assign s2_reopen = s2_q.valid && s2_expired;
  assign s2_pass_fresh = s2_q.limit != '0;
  assign s2_pass_running = count_q[s2_q.beam] < s2_q.limit;
  assign s2_pass = s2_expired ? s2_pass_fresh : s2_pass_running;

  // Form both counts ahead of the compare to keep the window test off the adder
  assign s2_count_running = s2_pass_running ? count_q[s2_q.beam] + 1'b1 : count_q[s2_q.beam];
  assign s2_count_next = s2_expired ? RATE_W'(s2_pass_fresh) : s2_count_running;

  // Update the windows, then apply a beam clear
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic record_hit;
    logic clear_hit;

    assign record_hit = s2_q.valid && (s2_q.beam == BEAM_W'(beam));
    assign clear_hit  = s2_q.clear && (s2_q.clear_beam == BEAM_W'(beam));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[beam]  <= 1'b0;
        start_q[beam] <= '0;
        count_q[beam] <= '0;
      end else if (ctrl_all_clear || record_hit || clear_hit) begin
        if (ctrl_all_clear || clear_hit) begin
          open_q[beam]  <= 1'b0;
          start_q[beam] <= '0;
          count_q[beam] <= '0;
        end else begin
          open_q[beam] <= 1'b1;
          if (s2_expired) begin
            start_q[beam] <= s2_q.time_seq;
          end
          count_q[beam] <= s2_count_next;
        end
      end
    end
  end

  // Register the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pass_q <= 1'b0;
      out_drop_q <= 1'b0;
      out_clear_q <= 1'b0;
      out_clear_beam_q <= '0;
    end else if (s2_q.valid || s2_q.clear || out_pass_q || out_drop_q || out_clear_q ||
                 ctrl_all_clear) begin
      out_pass_q <= s2_q.valid && s2_pass && !ctrl_all_clear;
      out_drop_q <= s2_q.valid && !s2_pass && !ctrl_all_clear;
      out_clear_q <= s2_q.clear && !ctrl_all_clear;
      out_clear_beam_q <= s2_q.clear_beam;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_q.valid) begin
      out_payload_q <= s2_q.payload;
    end
  end

  assign out_pass = out_pass_q;
  assign out_payload = out_payload_q;
  assign out_drop = out_drop_q;
  assign out_beam_clear = out_clear_q;
  assign out_clear_beam = out_clear_beam_q;
  assign rate_busy = s1_q.valid || s1_q.clear || s2_q.valid || s2_q.clear || out_pass_q ||
                     out_drop_q || out_clear_q;

endmodule
