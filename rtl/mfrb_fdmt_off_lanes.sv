// Off-chip FDMT adder lanes

module mfrb_fdmt_off_lanes
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  clear,
  input  logic                                  op_valid,
  input  off_op_t                               op,
  output logic                                  op_ready,
  input  logic                                  out_room,
  input  logic                                  rec_valid,
  input  off_rec_t                              rec,
  output logic                                  rec_ready,
  output logic                                  buf_rd_en,
  output logic                                  buf_rd_half,
  output logic     [LANES-1:0][BANK_ADDR_W-1:0] buf_rd_addr,
  input  logic     [LANES-1:0][ ROW_DATA_W-1:0] buf_rd_data,
  output logic                                  res_valid,
  output off_res_t                              res,
  output logic                                  busy,
  output logic                                  busy_store,
  output logic                                  held
);

  localparam int unsigned SUM_W = FDMT_WORD_W + 2;
  localparam int unsigned MAG_W = 11;
  localparam int unsigned TILE_BYTES_W = $clog2(BLOCK_LEN);
  localparam int unsigned WIN_W = 2 * TILE_W;
  localparam int unsigned LOW_STAGE = ITER_BUF_LATENCY + 1;
  localparam int unsigned STAGES = LOW_STAGE + 2;

  // Result metadata carried down the stages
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
    logic [LANES-1:0] bank;
    logic [SCALE_W-1:0] scale;
    logic shift;
  } meta_t;

  off_op_t  [        1:0]                             hold_op_q;
  logic     [        1:0]                             hold_valid_q;
  off_op_t                                            head;
  logic                                               take;
  logic     [        1:0]                             hold_count;
  logic     [        1:0]                             hold_count_next;

  off_rec_t [        1:0]                             win_q;
  logic     [        1:0]                             win_valid_q;
  logic     [ PAIR_W-1:0]                             base_q;
  logic                                               flush_q;

  logic     [ HIGH_W-1:0]                             high_max;
  logic                                               need_second;
  logic                                               accept;
  logic                                               shift;
  logic                                               flush_pop;
  logic                                               pop;
  logic     [        1:0]                             valid_after_pop;
  logic                                               push;
  meta_t                                              meta_in;

  logic     [   STAGES:1]                             stage_valid_q;
  meta_t    [   STAGES:1]                             meta_q;
  logic     [  LANES-1:0][     WIN_W-1:0]             win_s1_q;
  logic     [  LANES-1:0][TILE_BYTES_W:0]             skip_s1_q;
  logic     [  LANES-1:0][    TILE_W-1:0]             code_s2_q;
  logic     [LOW_STAGE:3][     LANES-1:0][TILE_W-1:0] code_carry_q;
  logic     [  LANES-1:0][ROW_DATA_W-1:0]             low_s5_q;
  logic     [  LANES-1:0][ BLOCK_LEN-1:0][ SUM_W-1:0] sum_s6_q;
  logic     [  LANES-1:0][ROW_DATA_W-1:0]             out_s7_q;

  // Hold up to two operations ahead of the window
  // The operation is registered here so that op_ready comes from a flop and never
  // depends on op. The second place keeps a new operation flowing every cycle.
  assign op_ready = !hold_valid_q[1];
  assign take = op_valid && op_ready;
  assign head = hold_op_q[0];
  assign hold_count = {1'b0, hold_valid_q[0]} + {1'b0, hold_valid_q[1]};
  assign hold_count_next = hold_count - {1'b0, accept} + {1'b0, take};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else if (clear) begin
      hold_valid_q <= '0;
    end else if (take || accept) begin
      hold_valid_q <= {hold_count_next == 2'd2, hold_count_next != 2'd0};
    end
  end

  always_ff @(posedge clk) begin
    if (accept && hold_valid_q[1]) begin
      hold_op_q[0] <= hold_op_q[1];
    end else if (take && (accept || !hold_valid_q[0])) begin
      hold_op_q[0] <= op;
    end
    if (take && hold_valid_q[0] && !accept) begin
      hold_op_q[1] <= op;
    end
  end

  // Accept an operation when both of its high rows sit in the window
  assign high_max = head.lane[1].valid ? head.lane[1].high : head.lane[0].high;
  assign need_second = PAIR_W'(high_max >> 1) != base_q;
  assign accept = hold_valid_q[0] && out_room && !flush_q && win_valid_q[0] &&
      (!need_second || win_valid_q[1]);

  // Slide the window one pair when the next operation can only need later
  // rows, and drop the rest of an iteration's pairs after its last one
  assign shift = accept && need_second && !head.iter_end;
  assign flush_pop = flush_q && win_valid_q[0];
  assign pop = shift || flush_pop;
  assign valid_after_pop = pop ? {1'b0, win_valid_q[1]} : win_valid_q;
  assign rec_ready = !valid_after_pop[1];
  assign push = rec_valid && rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
      base_q <= '0;
      flush_q <= 1'b0;
    end else if (clear) begin
      win_valid_q <= '0;
      base_q <= '0;
      flush_q <= 1'b0;
    end else if (pop || push || accept) begin
      win_valid_q[0] <= valid_after_pop[0] || push;
      win_valid_q[1] <= valid_after_pop[1] || (push && valid_after_pop[0]);
      if (flush_pop && win_q[0].last) begin
        flush_q <= 1'b0;
        base_q  <= '0;
      end else if (accept && head.iter_end) begin
        flush_q <= 1'b1;
      end else if (shift) begin
        base_q <= base_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      win_q[0] <= win_q[1];
    end
    if (push && !valid_after_pop[0]) begin
      win_q[0] <= rec;
    end else if (push) begin
      win_q[1] <= rec;
    end
  end

  // Read the low rows, the two lanes sit in different banks or share a row
  assign buf_rd_en   = accept;
  assign buf_rd_half = head.half;
  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      if (head.lane[0].low[0] == b[0] || !head.lane[1].valid) begin
        buf_rd_addr[b] = BANK_ADDR_W'(head.lane[0].low >> 1);
      end else begin
        buf_rd_addr[b] = BANK_ADDR_W'(head.lane[1].low >> 1);
      end
    end
  end

  always_comb begin
    meta_in.ctx = head.ctx;
    meta_in.pass = head.pass;
    meta_in.iter = head.iter;
    meta_in.half = head.half;
    meta_in.report = head.report;
    meta_in.out_high = head.out_high;
    meta_in.iter_end = head.iter_end;
    meta_in.block_end = head.block_end;
    meta_in.scale = SCALE_W'(CODE_SCALE[head.pass][head.iter]);
    meta_in.shift = WORD_SHIFT[head.pass][head.iter] != 0;
    for (int l = 0; l < LANES; l++) begin
      meta_in.valid[l] = head.lane[l].valid;
      meta_in.out[l]   = head.lane[l].out;
      meta_in.delay[l] = head.lane[l].delay;
      meta_in.bank[l]  = head.lane[l].low[0];
    end
  end

  // Advance the stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (clear) begin
      stage_valid_q <= '0;
    end else if (accept || (stage_valid_q != '0)) begin
      stage_valid_q <= {stage_valid_q[STAGES-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      meta_q[1] <= meta_in;
    end
    for (int s = 2; s <= STAGES; s++) begin
      if (stage_valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // Stage 1, pick the two tiles around each lane's lag
  always_ff @(posedge clk) begin
    if (accept) begin
      for (int l = 0; l < LANES; l++) begin
        logic     [      1:0] rel;
        off_rec_t             source;
        logic                 row;
        logic     [LAG_W-1:0] near;
        logic     [LAG_W-1:0] far;

        rel = 2'(head.lane[l].high - HIGH_W'({base_q, 1'b0}));
        source = win_q[rel[1]];
        row = rel[0];
        near = LAG_W'(head.lane[l].lag >> TILE_BYTES_W);
        far = near + 1'b1;
        win_s1_q[l] <= {pick_tile(source, row, near), pick_tile(source, row, far)};
        skip_s1_q[l] <= (TILE_BYTES_W + 1)'(BLOCK_LEN) -
            (TILE_BYTES_W + 1)'(head.lane[l].lag[TILE_BYTES_W-1:0]);
      end
    end
  end

  function automatic logic [TILE_W-1:0] pick_tile(off_rec_t source, logic row,
                                                  logic [LAG_W-1:0] lag);
    logic [LAG_W-1:0] index;
    logic             last_unused;

    last_unused = source.last;
    index = lag - source.first[row];
    if (lag == '0) begin
      return source.lag0[row];
    end else if (lag >= source.first[row] && index < LAG_W'(RING_TILES)) begin
      return source.ring[row][index];
    end
    return '0;
  endfunction

  // Stage 2, align the codes to the block
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int l = 0; l < LANES; l++) begin
        code_s2_q[l] <= TILE_W'(win_s1_q[l] >> (CODE_W * int'(skip_s1_q[l])));
      end
    end
  end

  // Carry the codes while the buffer read completes
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      code_carry_q[3] <= code_s2_q;
    end
    for (int s = 4; s <= LOW_STAGE; s++) begin
      if (stage_valid_q[s-1]) begin
        code_carry_q[s] <= code_carry_q[s-1];
      end
    end
  end

  // Take the low rows as the pipelined buffer returns them
  always_ff @(posedge clk) begin
    if (stage_valid_q[LOW_STAGE-1]) begin
      for (int l = 0; l < LANES; l++) begin
        low_s5_q[l] <= buf_rd_data[meta_q[LOW_STAGE-1].bank[l]];
      end
    end
  end

  // Decode the high half and add or subtract its magnitude, so the sign
  // costs no second carry chain
  always_ff @(posedge clk) begin
    if (stage_valid_q[LOW_STAGE]) begin
      for (int l = 0; l < LANES; l++) begin
        for (int t = 0; t < BLOCK_LEN; t++) begin
          logic [SUM_W-1:0] low;
          logic [SUM_W-1:0] high;

          low = SUM_W'($signed(low_s5_q[l][t*FDMT_WORD_W+:FDMT_WORD_W]));
          high = magnitude(code_carry_q[LOW_STAGE][l][t*CODE_W+:CODE_W-1], meta_q[LOW_STAGE].scale);
          sum_s6_q[l][t] <= code_carry_q[LOW_STAGE][l][t*CODE_W+CODE_W-1] ? low - high : low + high;
        end
      end
    end
  end

  function automatic logic [SUM_W-1:0] magnitude(logic [CODE_W-2:0] code,
                                                 logic [SCALE_W-1:0] scale);
    logic [MAG_W-1:0] mag;

    if (code[6:4] == '0) begin
      mag = MAG_W'(code[3:0]);
    end else begin
      mag = MAG_W'({1'b1, code[3:0]}) << (code[6:4] - 1'b1);
    end
    return SUM_W'(mag) << scale;
  endfunction

  // Round the sum back to a 16-bit word
  always_ff @(posedge clk) begin
    if (stage_valid_q[STAGES-1]) begin
      for (int l = 0; l < LANES; l++) begin
        for (int t = 0; t < BLOCK_LEN; t++) begin
          // The scale keeps every word below 2^15, so the dropped top bits
          // carry sign only
          out_s7_q[l][t*FDMT_WORD_W+:FDMT_WORD_W] <= meta_q[STAGES-1].shift ?
              FDMT_WORD_W'((sum_s6_q[l][t] + SUM_W'(1)) >> 1) : FDMT_WORD_W'(sum_s6_q[l][t]);
        end
      end
    end
  end

  always_comb begin
    res.ctx = meta_q[STAGES].ctx;
    res.pass = meta_q[STAGES].pass;
    res.iter = meta_q[STAGES].iter;
    res.half = meta_q[STAGES].half;
    res.report = meta_q[STAGES].report;
    res.out_high = meta_q[STAGES].out_high;
    res.iter_end = meta_q[STAGES].iter_end;
    res.block_end = meta_q[STAGES].block_end;
    res.valid = meta_q[STAGES].valid;
    res.out = meta_q[STAGES].out;
    res.delay = meta_q[STAGES].delay;
    res.data = out_s7_q;
  end

  assign res_valid = stage_valid_q[STAGES];

  // Report work in flight
  // Held operations have not started and count as stored work only, so a halt
  // can stop with operations still held, as it can with one in the sequencer.
  assign held = hold_valid_q[0];

  always_comb begin
    busy = stage_valid_q != '0;
    busy_store = 1'b0;
    for (int h = 0; h < 2; h++) begin
      busy_store |= hold_valid_q[h] && !hold_op_q[h].report;
    end
    for (int s = 1; s <= STAGES; s++) begin
      busy_store |= stage_valid_q[s] && !meta_q[s].report;
    end
  end

endmodule
