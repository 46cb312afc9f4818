// Ring slot proof of one beam and pass

module mfrb_fdmt_ring_formal
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
#(
  parameter int unsigned PASS = 0,
  // Eight block indices are the fewest that wrap the deepest ring (five
  // slots), so the proof sees every slot written over
  parameter int unsigned INDEX_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               want_block,
  input logic               want_first,
  input logic [INDEX_W-1:0] first_index,
  input logic [  LAG_W-1:0] lag
);

  localparam int unsigned FIRST_ITER = ONCHIP_LAST[PASS] + 1;
  localparam int unsigned MAX_SLOTS = MAX_DEPTH;
  localparam logic [INDEX_W-1:0] INDEX_LAST = '1;

  typedef logic [NUM_ITER_SLOTS-1:0][MAX_SLOTS-1:0][INDEX_W-1:0] owner_t;

  // Slot tracker
  logic                                          alloc;
  fdmt_blk_t                                     blk;
  logic                                          busy;
  logic                                          ctx_valid;
  off_ctx_t                                      ctx;

  // Environment state
  logic                                          past_valid_q;
  logic                                          started_q;
  logic                                          waiting_q;
  logic      [       INDEX_W-1:0]                index_q;
  logic      [       INDEX_W-1:0]                next_index;
  logic      [         LAG_W-1:0]                count_q;
  owner_t                                        owner_q;
  logic      [NUM_ITER_SLOTS-1:0][MAX_SLOTS-1:0] filled_q;
  logic                                          prev_valid_q;
  logic      [NUM_ITER_SLOTS-1:0][   SLOT_W-1:0] prev_slot_q;

  // Hold reset for the first cycle
  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) assume (!rst_n);
  end

  // Blocks follow each other, or restart with a first block. The index never
  // wraps here, and the slot count past the sequence wrap is left to simulation.
  assign next_index = (want_first || !started_q) ? first_index : index_q + 1'b1;
  assign alloc = rst_n && past_valid_q && want_block && !waiting_q && !busy && !ctx_valid &&
      !(started_q && !want_first && index_q == INDEX_LAST);

  assign blk.beam = '0;
  assign blk.pass = PASS_W'(PASS);
  assign blk.start = SEQ_W'(next_index) << BLOCK_LEN_W;
  assign blk.first = want_first || !started_q;
  assign blk.bank = '0;

  mfrb_fdmt_off_slot #(
    .INDEX_W(INDEX_W)
  ) u_slot (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (1'b0),
    .fdmt_base  ('0),
    .alloc_valid(alloc),
    .alloc_blk  (blk),
    .alloc_busy (busy),
    .ctx_valid  (ctx_valid),
    .ctx        (ctx)
  );

  // Track the block, its count of valid blocks and the slot owners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      waiting_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      owner_q <= '0;
      filled_q <= '0;
      prev_valid_q <= 1'b0;
      prev_slot_q <= '0;
    end else begin
      if (alloc) begin
        started_q <= 1'b1;
        waiting_q <= 1'b1;
        index_q   <= next_index;
        if (blk.first) begin
          filled_q <= '0;
          count_q <= '0;
          prev_valid_q <= 1'b0;
        end
      end
      if (ctx_valid) begin
        waiting_q <= 1'b0;
        count_q <= (count_q == LAG_W'(MAX_LAG)) ? count_q : count_q + 1'b1;
        prev_valid_q <= 1'b1;
        for (int i = FIRST_ITER; i <= NUM_ITERATIONS; i++) begin
          owner_q[i][ctx.slot[i]] <= index_q;
          filled_q[i][ctx.slot[i]] <= 1'b1;
          prev_slot_q[i] <= ctx.slot[i];
        end
      end
    end
  end

  // Check every ring of the pass when the block's slots are ready
  for (genvar i = FIRST_ITER; i <= NUM_ITERATIONS; i++) begin : g_ring
    localparam logic [SLOT_W-1:0] DEPTH = SLOT_W'(RING_DEPTH[PASS][i]);
    localparam int unsigned LAST_LAG = (LAG_MAX[PASS][i] + BLOCK_LEN - 1) / BLOCK_LEN;
    localparam int unsigned SLOT_BEATS = RING_SLOT_BYTES[PASS][i] / MEM_BEAT_BYTES;

    logic [SLOT_W-1:0] write_slot;
    logic [SLOT_W-1:0] read_slot;
    logic [SLOT_W-1:0] prev_read_slot;
    logic              lag_read;
    logic              lag_ring;

    assign write_slot = ctx.slot[i];
    assign read_slot = lag_slot(write_slot, lag, DEPTH);
    assign prev_read_slot = lag_slot(prev_slot_q[i], lag, DEPTH);
    assign lag_ring = (lag != '0) && (int'(lag) <= LAST_LAG);
    assign lag_read = lag_ring && (lag <= ctx.valid_lags);

    always_comb begin
      if (rst_n && ctx_valid) begin
        // The block writes slot b mod depth
        a_write_slot : assert (int'(write_slot) == int'(index_q) % int'(DEPTH));
        // Its slot offset is the slot in beats
        a_slot_off : assert (int'(ctx.slot_off[i]) == int'(write_slot) * SLOT_BEATS);
        // It never writes a slot that it or the block before it reads
        a_own_reads : assert (!lag_ring || read_slot != write_slot);
        a_prev_reads : assert (!(lag_ring && prev_valid_q) || prev_read_slot != write_slot);
        // Every slot it reads still holds the tile of block b - lag
        a_read_filled : assert (!lag_read || filled_q[i][read_slot]);
        a_read_owner : assert (!lag_read || owner_q[i][read_slot] == index_q - INDEX_W'(lag));
      end
    end
  end

  // The valid count is the number of blocks written since the first block
  always_comb begin
    if (rst_n && ctx_valid) begin
      a_valid_lags : assert (ctx.valid_lags == count_q);
    end
  end

  // Reach a block that reads every lag of its last ring
  always_comb begin
    if (rst_n) begin
      c_full : cover (ctx_valid && ctx.valid_lags == LAG_W'(MAX_LAG) && lag == LAG_W'(MAX_LAG));
    end
  end

  // Reach a block that writes over an older tile of the deepest ring
  always_comb begin
    if (rst_n) begin
      c_reuse :
      cover (ctx_valid && filled_q[NUM_ITERATIONS][ctx.slot[NUM_ITERATIONS]] &&
                       prev_valid_q && index_q != owner_q[NUM_ITERATIONS][ctx.slot[NUM_ITERATIONS]]);
    end
  end

endmodule
