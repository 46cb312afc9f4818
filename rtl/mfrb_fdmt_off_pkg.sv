// Off-chip FDMT engine types

package mfrb_fdmt_off_pkg;

  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;

  // Sizes derived from the tables
  function automatic int unsigned max_input_rows();
    int unsigned rows = 0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      if (ROW_TOTAL[p][ONCHIP_LAST[p]] > rows) rows = ROW_TOTAL[p][ONCHIP_LAST[p]];
    end
    return rows;
  endfunction

  function automatic int unsigned max_pairs();
    int unsigned pairs = 0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = ONCHIP_LAST[p] + 1; i <= NUM_ITERATIONS; i++) begin
        if ((HIGH_TOTAL[p][i] + 1) / 2 > pairs) pairs = (HIGH_TOTAL[p][i] + 1) / 2;
      end
    end
    return pairs;
  endfunction

  function automatic int unsigned max_tile_lag();
    int unsigned lag = 0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i <= NUM_ITERATIONS; i++) begin
        if ((LAG_MAX[p][i] + BLOCK_LEN - 1) / BLOCK_LEN > lag) begin
          lag = (LAG_MAX[p][i] + BLOCK_LEN - 1) / BLOCK_LEN;
        end
      end
    end
    return lag;
  endfunction

  function automatic int unsigned max_ring_depth();
    int unsigned depth = 0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i <= NUM_ITERATIONS; i++) begin
        if (RING_DEPTH[p][i] > depth) depth = RING_DEPTH[p][i];
      end
    end
    return depth;
  endfunction

  function automatic int unsigned max_ring_bytes();
    int unsigned bytes = 0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i <= NUM_ITERATIONS; i++) begin
        if (RING_DEPTH[p][i] * RING_SLOT_BYTES[p][i] > bytes) begin
          bytes = RING_DEPTH[p][i] * RING_SLOT_BYTES[p][i];
        end
      end
    end
    return bytes;
  endfunction

  localparam int unsigned NUM_ITER_SLOTS = NUM_ITERATIONS + 1;
  localparam int unsigned ITER_W = $clog2(NUM_ITER_SLOTS);
  localparam int unsigned MAX_ROWS = max_input_rows();
  localparam int unsigned ROW_IDX_W = $clog2(MAX_ROWS);
  localparam int unsigned BANK_DEPTH = (MAX_ROWS + 1) / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned MAX_PAIRS = max_pairs();
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS + 1);
  localparam int unsigned HIGH_W = PAIR_W + 1;
  localparam int unsigned MAX_LAG = max_tile_lag();
  localparam int unsigned LAG_W = $clog2(MAX_LAG + 2);
  localparam int unsigned MAX_DEPTH = max_ring_depth();
  localparam int unsigned SLOT_W = $clog2(MAX_DEPTH);
  localparam int unsigned SLOT_OFF_W = $clog2(max_ring_bytes() / MEM_BEAT_BYTES + 1);
  localparam int unsigned BLOCK_W = SEQ_W - BLOCK_LEN_W;
  localparam int unsigned SUB_W = $clog2(NUM_SUB_BANDS);
  localparam int unsigned RING_ROW_W = $clog2(NUM_RING_ROWS + 1);
  localparam int unsigned RING_BEAM_BEATS = RING_BEAM_BYTES / MEM_BEAT_BYTES;
  localparam int unsigned SPLIT_W = 32;
  localparam int unsigned SCALE_W = 3;

  // Companded code and tiles
  localparam int unsigned CODE_W = 8;
  localparam int unsigned TILE_W = BLOCK_LEN * CODE_W;
  localparam int unsigned ROW_DATA_W = BLOCK_LEN * FDMT_WORD_W;
  localparam int unsigned LANES = 2;
  localparam int unsigned RING_TILES = 3;

  // Read latency of the iteration buffer, a request register ahead of the
  // pipelined RAM wrapper
  localparam int unsigned ITER_BUF_LATENCY = 5;

  // Blocks held at once, one loading, one computing and two draining
  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);

  // Prefetch window in tile pairs, and the longest read run
  localparam int unsigned PF_PAIRS = 256;
  localparam int unsigned PF_W = $clog2(PF_PAIRS);
  localparam int unsigned PF_CNT_W = PF_W + 1;
  localparam int unsigned RUN_MAX = 64;
  localparam int unsigned RUN_W = $clog2(RUN_MAX + 1);

  // Table reads by pass and iteration. The arithmetic runs on constants inside
  // the loops, so each read becomes a small constant mux with no divider.
  function automatic logic [PAIR_W-1:0] tab_high_pairs(logic [PASS_W-1:0] pass,
                                                       logic [ITER_W-1:0] iter);
    logic [PAIR_W-1:0] pairs = '0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
        if ((pass == PASS_W'(p)) && (iter == ITER_W'(i))) begin
          pairs = PAIR_W'((HIGH_TOTAL[p][i] + 1) / 2);
        end
      end
    end
    return pairs;
  endfunction

  function automatic logic [SLOT_OFF_W:0] tab_slot_beats(logic [PASS_W-1:0] pass,
                                                         logic [ITER_W-1:0] iter);
    logic [SLOT_OFF_W:0] beats = '0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
        if ((pass == PASS_W'(p)) && (iter == ITER_W'(i))) begin
          beats = (SLOT_OFF_W + 1)'(RING_SLOT_BYTES[p][i] / MEM_BEAT_BYTES);
        end
      end
    end
    return beats;
  endfunction

  function automatic logic [SLOT_OFF_W:0] tab_ring_beats(logic [PASS_W-1:0] pass,
                                                         logic [ITER_W-1:0] iter);
    logic [SLOT_OFF_W:0] beats = '0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
        if ((pass == PASS_W'(p)) && (iter == ITER_W'(i))) begin
          beats = (SLOT_OFF_W + 1)'(RING_DEPTH[p][i] * (RING_SLOT_BYTES[p][i] / MEM_BEAT_BYTES));
        end
      end
    end
    return beats;
  endfunction

  function automatic logic [MEM_ADDR_W-1:0] tab_ring_base(logic [PASS_W-1:0] pass,
                                                          logic [ITER_W-1:0] iter);
    logic [MEM_ADDR_W-1:0] beats = '0;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = 0; i < NUM_ITER_SLOTS; i++) begin
        if ((pass == PASS_W'(p)) && (iter == ITER_W'(i))) begin
          beats = MEM_ADDR_W'(RING_BASE[p][i] / MEM_BEAT_BYTES);
        end
      end
    end
    return beats;
  endfunction

  // Ring slot that a tile lag points at, from the slot of the block
  function automatic logic [SLOT_W-1:0] lag_slot(logic [SLOT_W-1:0] slot, logic [LAG_W-1:0] lag,
                                                 logic [SLOT_W-1:0] depth);
    if ({1'b0, slot} >= (SLOT_W + 1)'(lag)) begin
      return slot - SLOT_W'(lag);
    end
    return slot + depth - SLOT_W'(lag);
  endfunction

  // Block context
  typedef struct packed {
    fdmt_blk_t blk;
    logic [LAG_W-1:0] valid_lags;
    logic [NUM_ITER_SLOTS-1:0][SLOT_W-1:0] slot;
    logic [NUM_ITER_SLOTS-1:0][SLOT_OFF_W-1:0] slot_off;
    logic [NUM_ITER_SLOTS-1:0][MEM_ADDR_W-1:0] ring_base;
  } off_ctx_t;

  // One lane of a sequencer operation
  typedef struct packed {
    logic valid;
    logic [ROW_IDX_W-1:0] low;
    logic [HIGH_W-1:0] high;
    logic [DELAY_W-1:0] lag;
    logic [ROW_IDX_W-1:0] out;
    logic [DELAY_W-1:0] delay;
  } off_lane_op_t;

  // Two output rows of one sub-band
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PASS_W-1:0] pass;
    logic [ITER_W-1:0] iter;
    logic half;
    logic report;
    logic out_high;
    logic iter_end;
    logic block_end;
    off_lane_op_t [LANES-1:0] lane;
  } off_op_t;

  // Tiles of two high rows, as the loader hands them to the lanes
  typedef struct packed {
    logic last;
    logic [LANES-1:0][LAG_W-1:0] first;
    logic [LANES-1:0][RING_TILES-1:0][TILE_W-1:0] ring;
    logic [LANES-1:0][TILE_W-1:0] lag0;
  } off_rec_t;

  // Ring tile lags that one pair of rows needs
  typedef struct packed {
    logic last;
    logic [LANES-1:0][LAG_W-1:0] first;
    logic [LANES-1:0][LAG_W-1:0] final_lag;
  } off_pair_t;

  // Read run, one lag over consecutive pairs
  typedef struct packed {
    logic [PF_W-1:0]  pair;
    logic [LAG_W-1:0] lag;
    logic [RUN_W-1:0] beats;
  } off_run_t;

  // Encoded rows on their way to the beat former
  typedef struct packed {
    logic [LANES-1:0] valid;
    logic [CTX_W-1:0] ctx;
    logic [ITER_W-1:0] iter;
    logic last;
  } off_tile_meta_t;

  // Results of the lanes
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PASS_W-1:0] pass;
    logic [ITER_W-1:0] iter;
    logic half;
    logic report;
    logic out_high;
    logic iter_end;
    logic block_end;
    logic [LANES-1:0] valid;
    logic [LANES-1:0][ROW_IDX_W-1:0] out;
    logic [LANES-1:0][DELAY_W-1:0] delay;
    logic [LANES-1:0][ROW_DATA_W-1:0] data;
  } off_res_t;

endpackage
