// Memory manager burst arbiter

module mfrb_mm_arb
  import mfrb_pkg::*;
#(
  parameter  int unsigned BURST_W       = 4,
  parameter  int unsigned CREDIT_PERIOD = 128,
  parameter  int unsigned CREDIT_STEP   = 7,
  parameter  int unsigned CREDIT_MAX    = 64,
  localparam int unsigned RR_CLIENTS    = MM_CLIENTS - 1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic [ MM_CLIENTS-1:0]                  request,
  input  logic [ MM_CLIENTS-1:0][    BURST_W-1:0] request_len,
  input  logic                                    ring_fill,
  input  logic [ RR_CLIENTS-1:0][MM_WEIGHT_W-1:0] weight,
  input  logic                                    enable,
  output logic                                    grant_valid,
  output logic [ MM_CLIENTS-1:0]                  grant,
  output logic [MM_CLIENT_W-1:0]                  grant_client
);

  localparam int unsigned RR_W = $clog2(RR_CLIENTS);
  localparam int unsigned QUANTUM_SHIFT = $clog2(MEM_MAX_BURST);
  localparam int unsigned USED_W = MM_WEIGHT_W + QUANTUM_SHIFT + 1;
  localparam int unsigned BEATS_W = BURST_W + 1;
  localparam int unsigned TIMER_W = $clog2(CREDIT_PERIOD);
  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + CREDIT_STEP + 1);
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(CREDIT_PERIOD - 1);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(CREDIT_MAX);
  localparam logic [CREDIT_W-1:0] CREDIT_ADD = CREDIT_W'(CREDIT_STEP);

  logic [ RR_CLIENTS-1:0]             rr_request;
  logic [ RR_CLIENTS-1:0][USED_W-1:0] quantum;
  logic [    BEATS_W-1:0]             cutout_beats;
  logic                               boost;
  logic                               ring_live;
  logic                               turn_open;
  logic                               next_found;
  logic [       RR_W-1:0]             next_turn;
  logic [MM_CLIENT_W-1:0]             chosen;
  logic [    BEATS_W-1:0]             grant_beats;
  logic                               take_turn;
  logic                               take_next;
  logic                               cutout_wait;
  logic                               credit_tick;
  logic                               cutout_granted;
  logic [   CREDIT_W-1:0]             credit_grown;
  logic [   CREDIT_W-1:0]             credit_next;

  logic [       RR_W-1:0]             turn_q;
  logic [     USED_W-1:0]             used_q;
  logic [    TIMER_W-1:0]             timer_q;
  logic [   CREDIT_W-1:0]             credit_q;

  // Check the round-robin size
  if (RR_CLIENTS != (1 << RR_W)) begin : g_size_check
    $error("mfrb_mm_arb needs a power-of-two count of round-robin clients");
  end

  // Scale the weights, zero counts as one
  for (genvar r = 0; r < RR_CLIENTS; r++) begin : g_quantum
    assign rr_request[r] = request[r+1];
    assign quantum[r] = (weight[r] == '0) ? USED_W'(MEM_MAX_BURST)
                                           : USED_W'(weight[r]) << QUANTUM_SHIFT;
  end

  // Let the cut-out DMA jump the round robin when its credit covers the burst
  assign cutout_beats = BEATS_W'(request_len[MM_CUTOUT]) + 1'b1;
  assign boost = request[MM_CUTOUT] && (credit_q >= CREDIT_W'(cutout_beats));

  // Keep the turn while the quantum lasts
  assign turn_open = rr_request[turn_q] && (used_q < quantum[turn_q]);

  // Find the next requesting client after the turn
  always_comb begin
    next_found = 1'b0;
    next_turn  = turn_q;
    for (int unsigned offset = 1; offset <= RR_CLIENTS; offset++) begin
      if (!next_found && rr_request[turn_q+RR_W'(offset)]) begin
        next_found = 1'b1;
        next_turn  = turn_q + RR_W'(offset);
      end
    end
  end

  // Choose the client: live ring writes, the cut-out credit, gap fill, then
  // the round robin. A gap fill can hold the port for many sample periods,
  // so the credit goes ahead of it to keep the DMA guarantee.
  assign ring_live = request[MM_RING_WRITER] && !ring_fill;

  always_comb begin
    take_turn = 1'b0;
    take_next = 1'b0;
    if (ring_live) begin
      chosen = MM_RING_WRITER;
    end else if (boost) begin
      chosen = MM_CUTOUT;
    end else if (request[MM_RING_WRITER]) begin
      chosen = MM_RING_WRITER;
    end else if (turn_open) begin
      chosen = MM_CLIENT_W'(turn_q) + 1'b1;
      take_turn = 1'b1;
    end else begin
      chosen = MM_CLIENT_W'(next_turn) + 1'b1;
      take_next = next_found;
    end
  end

  assign grant_valid  = enable && (|request);
  assign grant_client = chosen;
  assign grant_beats  = BEATS_W'(request_len[chosen]) + 1'b1;

  always_comb begin
    grant = '0;
    grant[chosen] = grant_valid;
  end

  // Advance the turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      used_q <= '0;
    end else if (grant_valid && (take_turn || take_next)) begin
      turn_q <= take_turn ? turn_q : next_turn;
      used_q <= (take_turn ? used_q : '0) + USED_W'(grant_beats);
    end
  end

  // Count the cycles the cut-out DMA waits
  assign cutout_wait = request[MM_CUTOUT];
  assign credit_tick = cutout_wait && (timer_q == TIMER_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (cutout_wait) begin
      timer_q <= credit_tick ? '0 : timer_q + 1'b1;
    end
  end

  // Grow and spend the cut-out credit
  assign cutout_granted = grant[MM_CUTOUT];

  always_comb begin
    credit_grown = credit_q;
    if (credit_tick) begin
      credit_grown = (credit_q + CREDIT_ADD > CREDIT_FULL) ? CREDIT_FULL : credit_q + CREDIT_ADD;
    end
    credit_next = credit_grown;
    if (cutout_granted) begin
      credit_next = (credit_grown > CREDIT_W'(cutout_beats)) ? credit_grown - CREDIT_W'(cutout_beats)
                                                              : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (credit_tick || cutout_granted) begin
      credit_q <= credit_next;
    end
  end

endmodule
