// On-chip FDMT engine types

package mfrb_fdmt_on_pkg;
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;

  // Input block
  localparam int unsigned IN_SAMPLES = INPUT_OVERLAP + BLOCK_LEN;
  localparam int unsigned IN_SAMPLE_W = 8;
  localparam int unsigned IN_CHANNEL_PAIRS = NUM_CHANNELS / 2;
  localparam int unsigned PAIR_W = 2 * IN_SAMPLE_W;
  localparam int unsigned PAIRS_PER_BEAT = AXI_DATA_W / PAIR_W;
  localparam int unsigned PAIR_LANE_W = $clog2(PAIRS_PER_BEAT);
  localparam int unsigned IN_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1;
  localparam int unsigned IN_SAMPLE_IDX_W = $clog2(IN_SAMPLES);
  localparam int unsigned IN_DEPTH = 2 * SPEC_BEATS;
  localparam int unsigned IN_ADDR_W = $clog2(IN_DEPTH);
  localparam int unsigned INIT_SUM_W = IN_SAMPLE_W + $clog2(INPUT_OVERLAP + 1);
  localparam int unsigned INIT_ROW_W = $clog2(INPUT_OVERLAP + 1);

  // Widest on-chip iteration of any pass
  function automatic int unsigned onchip_width();
    int unsigned widest = 0;
    for (int unsigned p = 0; p < NUM_PASSES; p++) begin
      for (int unsigned i = 0; i <= ONCHIP_LAST[p]; i++) begin
        if (ITER_WIDTH[p][i] > widest) widest = ITER_WIDTH[p][i];
      end
    end
    return widest;
  endfunction

  // Block buffers
  localparam int unsigned BUF_W = onchip_width();
  localparam int unsigned ROW_BITS = BLOCK_LEN * BUF_W;
  localparam int unsigned BUF_GROUP_ROWS = ONCHIP_GROUP_ROWS;
  localparam int unsigned BUF_BANK_DEPTH = ONCHIP_BANK_WORDS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_BANK_DEPTH);
  localparam int unsigned POS_W = $clog2(BUF_GROUP_ROWS + 2);
  localparam int unsigned BUF_PORTS = 4;

  // Read latency of the pipelined RAM wrapper, on which both buffers sit
  localparam int unsigned BUF_READ_LATENCY = 4;

  // Delay split and lags
  localparam int unsigned SPLIT_W = 31;
  localparam int unsigned DLO_W = SPLIT_W - SPLIT_FRAC_W;
  localparam int unsigned LAG_W = $clog2(BLOCK_LEN + 1);
  localparam int unsigned SUB_IDX_W = $clog2(NUM_SUB_BANDS + 1);
  localparam int unsigned COUNT_W = $clog2(TAB_DELAYS + 1);

  // History SRAM, lines of 16 words interleaved over the columns by line address
  localparam int unsigned HIST_LINE_WORDS = 16;
  localparam int unsigned HIST_OFFSET_W = $clog2(HIST_LINE_WORDS);
  localparam int unsigned HIST_LINE_BITS = HIST_LINE_WORDS * HIST_WORD_W;
  localparam int unsigned HIST_COLS = 32;
  localparam int unsigned HIST_COL_W = $clog2(HIST_COLS);
  localparam int unsigned HIST_TILE_LINES = 256;
  localparam int unsigned HIST_TILE_ADDR_W = $clog2(HIST_TILE_LINES);
  localparam int unsigned HIST_GROUP_TILES = 8;
  localparam int unsigned HIST_FIELD_WORDS = ROW_BITS / HIST_WORD_W;
  localparam int unsigned HIST_TOTAL_WORDS = NUM_BEAMS * HIST_BEAM_WORDS;
  localparam int unsigned HIST_LINES = (HIST_TOTAL_WORDS + HIST_LINE_WORDS - 1) / HIST_LINE_WORDS;
  localparam int unsigned HIST_COL_LINES = (HIST_LINES + HIST_COLS - 1) / HIST_COLS;
  localparam int unsigned HIST_COL_TILES = (HIST_COL_LINES + HIST_TILE_LINES - 1) / HIST_TILE_LINES;
  localparam int unsigned HIST_COL_GROUPS = (HIST_COL_TILES + HIST_GROUP_TILES - 1) / HIST_GROUP_TILES;
  localparam int unsigned HIST_ROW_W = $clog2(HIST_COL_TILES * HIST_TILE_LINES);
  localparam int unsigned HIST_LINE_W = HIST_ROW_W + HIST_COL_W;
  localparam int unsigned HIST_ADDR_W = HIST_LINE_W + HIST_OFFSET_W;
  localparam int unsigned HIST_TILE_W = (HIST_COL_TILES > 1) ? $clog2(HIST_COL_TILES) : 1;
  localparam int unsigned HIST_GROUP_W = (HIST_COL_GROUPS > 1) ? $clog2(HIST_COL_GROUPS) : 1;
  localparam int unsigned HIST_SPAN_LINES =
      (2 * HIST_LINE_WORDS - 2 + HIST_PAIR_WORDS) / HIST_LINE_WORDS;
  localparam int unsigned HIST_SPAN_WORDS = HIST_SPAN_LINES * HIST_LINE_WORDS;
  localparam int unsigned HIST_SPAN_W = $clog2(HIST_SPAN_LINES + 1);
  localparam int unsigned HIST_IDX_W = $clog2(NUM_HIST_ROWS + 2);
  localparam int unsigned HIST_RW_W = $clog2(HIST_FIELD_WORDS + 1);
  localparam int unsigned HIST_W_MIN = IN_SAMPLE_W;
  localparam int unsigned HIST_W_MAX = BUF_W;
  localparam int unsigned HIST_WIDTH_W = $clog2(HIST_W_MAX + 1);

  // Stages that the history adds ahead of the lanes
  localparam int unsigned HIST_LEAD = 6;

  typedef logic [HIST_LINE_WORDS-1:0][HIST_WORD_W-1:0] hist_line_t;

  typedef logic [BLOCK_LEN-1:0][BUF_W-1:0] row_t;
  typedef logic [HIST_FIELD_WORDS-1:0][HIST_WORD_W-1:0] field_t;

  // Operand source of one output row
  typedef enum logic [1:0] {
    SEL_CACHE = 2'd0,
    SEL_NEW0  = 2'd1,
    SEL_NEW1  = 2'd2
  } row_sel_e;

  // Two output rows of one iteration cycle
  typedef struct packed {
    logic [1:0]                 out_valid;
    logic [1:0][LAG_W-1:0]      d_lo;
    logic [1:0][1:0]            low_sel;
    logic [1:0][1:0]            high_sel;
    logic [1:0]                 low_new;
    logic [1:0]                 high_new;
    logic [POS_W-1:0]           low_pos;
    logic [POS_W-1:0]           high_pos;
    logic [1:0][HIST_IDX_W-1:0] hist_entry;
    logic [1:0]                 wr_group;
    logic [1:0][POS_W-1:0]      wr_pos;
  } pair_t;

  // Sub-band or channel-pair record from the tables
  typedef struct packed {
    logic [SUB_IDX_W-1:0]  ordinal;
    logic [COUNT_W-1:0]    count;
    logic [INIT_ROW_W-1:0] first;
    logic [COUNT_W-1:0]    count_odd;
    logic [INIT_ROW_W-1:0] first_odd;
    logic [SPLIT_W-1:0]    split_start;
    logic [SPLIT_W-1:0]    split_second;
    logic [SPLIT_W-1:0]    split_third;
    logic [SPLIT_W-1:0]    ratio;
    logic [SPLIT_W-1:0]    ratio_twice;
  } sub_rec_t;

  // Block buffer ports
  typedef struct packed {
    logic                  re;
    logic [BUF_ADDR_W-1:0] addr;
  } buf_rd_t;

  typedef struct packed {
    logic                  we;
    logic [BUF_ADDR_W-1:0] addr;
    row_t                  data;
  } buf_wr_t;

  // Buffer port of a sub-band parity and a row parity
  function automatic int unsigned buf_port(int unsigned group, int unsigned bank);
    return 2 * group + bank;
  endfunction

endpackage
