// Off-chip FDMT ring slots of a block

module mfrb_fdmt_off_slot
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
#(
  parameter int unsigned INDEX_W = BLOCK_W + 1
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  input  logic      [PAGE_W-1:0] fdmt_base,
  input  logic                   alloc_valid,
  input  fdmt_blk_t              alloc_blk,
  output logic                   alloc_busy,
  output logic                   ctx_valid,
  output off_ctx_t               ctx
);

  localparam int unsigned STEP_W = $clog2(INDEX_W + 3);
  localparam logic [STEP_W-1:0] STEP_BASE = STEP_W'(INDEX_W);
  localparam logic [STEP_W-1:0] STEP_RING = STEP_W'(INDEX_W + 1);
  localparam logic [LAG_W-1:0] LAG_SAT = LAG_W'(MAX_LAG);
  localparam int unsigned BASE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam int unsigned BEAM_OFF_W = MEM_ADDR_W;

  typedef logic [NUM_ITER_SLOTS-1:0][SLOT_W-1:0] slot_arr_t;
  typedef logic [NUM_ITER_SLOTS-1:0][SLOT_OFF_W-1:0] off_arr_t;

  logic                                                      busy_q;
  logic      [        STEP_W-1:0]                            step_q;
  fdmt_blk_t                                                 blk_q;
  logic      [       INDEX_W-1:0]                            index_q;
  logic      [         LAG_W-1:0]                            lags_q;
  slot_arr_t                                                 slot_q;
  off_arr_t                                                  off_q;
  logic      [    BEAM_OFF_W-1:0]                            beam_off_q;
  logic      [    MEM_ADDR_W-1:0]                            beam_base_q;
  logic      [NUM_ITER_SLOTS-1:0][MEM_ADDR_W-1:0]            ring_base_q;
  logic                                                      done_q;
  logic      [     NUM_BEAMS-1:0][NUM_PASSES-1:0][LAG_W-1:0] written_q;
  logic      [     NUM_BEAMS-1:0][NUM_PASSES-1:0]            wrapped_q;

  logic      [         LAG_W-1:0]                            lags_now;
  logic                                                      index_bit;
  logic                                                      beam_bit;
  slot_arr_t                                                 slot_next;
  off_arr_t                                                  off_next;
  logic      [        BEAM_W-1:0]                            beam_bits_q;
  logic                                                      accept;
  logic                                                      wrapped_now;
  logic      [       INDEX_W-1:0]                            index_now;

  assign accept   = alloc_valid && !busy_q && !done_q;

  // Count the blocks written since the last first block
  assign lags_now = alloc_blk.first ? '0 : written_q[alloc_blk.beam][alloc_blk.pass];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else if (accept) begin
      written_q[alloc_blk.beam][alloc_blk.pass] <=
          (lags_now == LAG_SAT) ? LAG_SAT : lags_now + 1'b1;
    end
  end

  // Number the blocks after the sequence wrap on from 2^(BLOCK_W-pass), so that
  // the slots of a ring continue across it. The flag clears at a first block.
  assign wrapped_now = !alloc_blk.first &&
                       (wrapped_q[alloc_blk.beam][alloc_blk.pass] ||
                        (alloc_blk.start[SEQ_W-1:BLOCK_LEN_W] == '0));
  assign index_now = INDEX_W'(alloc_blk.start >> BLOCK_LEN_W) |
                     (INDEX_W'(wrapped_now) << (BLOCK_W - 32'(alloc_blk.pass)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= '0;
    end else if (clear) begin
      wrapped_q <= '0;
    end else if (accept) begin
      wrapped_q[alloc_blk.beam][alloc_blk.pass] <= wrapped_now;
    end
  end

  // Reduce the block index modulo each ring depth, one bit a step, most
  // significant bit first, and scale the remainder to beats as it goes
  assign index_bit = index_q[INDEX_W-1];
  assign beam_bit  = beam_bits_q[BEAM_W-1];

  always_comb begin
    for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
      logic [SLOT_W:0] remainder;
      logic [SLOT_OFF_W:0] offset;
      logic [SLOT_W:0] depth;
      logic [SLOT_OFF_W:0] slot_beats;

      depth = (SLOT_W + 1)'(RING_DEPTH[blk_q.pass][i]);
      slot_beats = tab_slot_beats(blk_q.pass, ITER_W'(i));
      remainder = {slot_q[i], index_bit};
      offset = {off_q[i], 1'b0} + (index_bit ? slot_beats : '0);
      if (depth == '0) begin
        remainder = '0;
        offset = '0;
      end else if (remainder >= depth) begin
        remainder = remainder - depth;
        offset = offset - tab_ring_beats(blk_q.pass, ITER_W'(i));
      end
      slot_next[i] = SLOT_W'(remainder);
      off_next[i]  = SLOT_OFF_W'(offset);
    end
  end

  // Step through the index, then add the bases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      done_q <= 1'b0;
    end else if (clear) begin
      busy_q <= 1'b0;
      step_q <= '0;
      done_q <= 1'b0;
    end else if (busy_q || accept || done_q) begin
      done_q <= busy_q && (step_q == STEP_RING);
      if (!busy_q) begin
        busy_q <= accept;
        step_q <= '0;
      end else begin
        busy_q <= step_q != STEP_RING;
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      blk_q <= alloc_blk;
      beam_bits_q <= alloc_blk.beam;
      index_q <= index_now;
      lags_q <= lags_now;
      slot_q <= '0;
      off_q <= '0;
      beam_off_q <= '0;
    end else if (busy_q && step_q < STEP_BASE) begin
      index_q <= index_q << 1;
      slot_q  <= slot_next;
      off_q   <= off_next;
      if (step_q < STEP_W'(BEAM_W)) begin
        beam_bits_q <= beam_bits_q << 1;
        beam_off_q  <= (beam_off_q << 1) + (beam_bit ? BEAM_OFF_W'(RING_BEAM_BEATS) : '0);
      end
    end else if (busy_q && step_q == STEP_BASE) begin
      beam_base_q <= (MEM_ADDR_W'(fdmt_base) << BASE_SHIFT) + beam_off_q;
    end else if (busy_q) begin
      for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
        ring_base_q[i] <= beam_base_q + tab_ring_base(blk_q.pass, ITER_W'(i));
      end
    end
  end

  assign alloc_busy = busy_q || done_q;
  assign ctx_valid = done_q;
  assign ctx.blk = blk_q;
  assign ctx.valid_lags = lags_q;
  assign ctx.slot = slot_q;
  assign ctx.slot_off = off_q;
  assign ctx.ring_base = ring_base_q;

endmodule
