// Off-chip FDMT ring writes

module mfrb_fdmt_off_write
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                                             clk,
  input  logic                                             rst_n,
  input  logic                                             clear,
  input  logic                                             ctrl_all_halt,
  input  off_ctx_t       [        NUM_CTX-1:0]             ctx,
  input  logic                                             tile_valid,
  input  off_tile_meta_t                                   tile_meta,
  input  logic           [LANES*BLOCK_LEN-1:0][CODE_W-1:0] tile_code,
  output logic                                             off_mm_wr_valid,
  output mm_wr_beat_t                                      off_mm_wr_beat,
  input  logic                                             mm_off_wr_ready,
  input  logic                                             mm_off_wr_done,
  output logic                                             code_valid,
  output logic           [     AXI_DATA_W-1:0]             code_data,
  input  logic                                             code_ready,
  output logic                                             room,
  output logic                                             busy,
  output logic                                             quiet
);

  localparam int unsigned WR_DEPTH = 64;
  localparam int unsigned CODE_DEPTH = 1024;
  localparam int unsigned PIPE_SLACK = 16;
  localparam int unsigned WR_LEVEL_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned CODE_LEVEL_W = $clog2(CODE_DEPTH + 1);
  localparam int unsigned MARK_W = 8;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic mark;
  } wr_entry_t;

  logic                         pend_valid_q;
  logic      [      TILE_W-1:0] pend_tile_q;
  logic                         pad_valid_q;
  logic      [       CTX_W-1:0] pad_ctx_q;
  logic      [      ITER_W-1:0] pad_iter_q;
  logic      [      PAIR_W-1:0] beat_index_q;
  logic                         beat_valid;
  logic      [  AXI_DATA_W-1:0] beat_data;
  logic                         beat_last;
  logic      [       CTX_W-1:0] beat_ctx;
  logic      [      ITER_W-1:0] beat_iter;
  logic                         beat_valid_q;
  logic      [  AXI_DATA_W-1:0] beat_data_q;
  logic                         beat_last_q;
  logic      [      PAIR_W-1:0] beat_pair_q;
  logic      [  MEM_ADDR_W-1:0] beat_base_q;
  wr_entry_t                    wr_in;
  logic      [  WR_LEVEL_W-1:0] wr_level;
  logic                         wr_in_ready;
  logic                         wr_head_valid;
  wr_entry_t                    wr_head;
  logic                         wr_offer_q;
  logic                         wr_issue;
  logic      [CODE_LEVEL_W-1:0] code_level;
  logic                         code_in_ready;
  logic      [      MARK_W-1:0] marks_open_q;
  logic                         ready_unused;

  // Pair the tiles into beats, rows 2k and 2k+1 of a slot. The padding beat
  // of an odd row count goes out one cycle later, which is free because the
  // next iteration begins with a low sub-band.
  always_comb begin
    logic [TILE_W-1:0] first_tile;
    logic [TILE_W-1:0] second_tile;

    first_tile = tile_code[BLOCK_LEN-1:0];
    second_tile = tile_code[LANES*BLOCK_LEN-1:BLOCK_LEN];
    beat_valid = 1'b0;
    beat_data = '0;
    beat_last = 1'b0;
    beat_ctx = tile_meta.ctx;
    beat_iter = tile_meta.iter;
    if (pad_valid_q) begin
      beat_valid = 1'b1;
      beat_data  = {{TILE_W{1'b0}}, pend_tile_q};
      beat_last  = 1'b1;
      beat_ctx   = pad_ctx_q;
      beat_iter  = pad_iter_q;
    end else if (tile_valid && pend_valid_q) begin
      beat_valid = 1'b1;
      beat_data  = {first_tile, pend_tile_q};
      beat_last  = tile_meta.last && !tile_meta.valid[1];
    end else if (tile_valid && tile_meta.valid[1]) begin
      beat_valid = 1'b1;
      beat_data  = {second_tile, first_tile};
      beat_last  = tile_meta.last;
    end else if (tile_valid && tile_meta.last) begin
      beat_valid = 1'b1;
      beat_data  = {{TILE_W{1'b0}}, first_tile};
      beat_last  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pad_valid_q  <= 1'b0;
    end else if (clear) begin
      pend_valid_q <= 1'b0;
      pad_valid_q  <= 1'b0;
    end else if (tile_valid || pad_valid_q) begin
      pad_valid_q <= tile_valid && pend_valid_q && tile_meta.valid[1] && tile_meta.last;
      if (pad_valid_q) begin
        pend_valid_q <= 1'b0;
      end else if (pend_valid_q) begin
        pend_valid_q <= tile_meta.valid[1];
      end else begin
        pend_valid_q <= !tile_meta.valid[1] && !tile_meta.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_valid) begin
      if (pend_valid_q) begin
        pend_tile_q <= tile_code[LANES*BLOCK_LEN-1:BLOCK_LEN];
      end else begin
        pend_tile_q <= tile_code[BLOCK_LEN-1:0];
      end
      pad_ctx_q  <= tile_meta.ctx;
      pad_iter_q <= tile_meta.iter;
    end
  end

  // Number the beats of each ring slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (clear) begin
      beat_index_q <= '0;
    end else if (beat_valid) begin
      beat_index_q <= beat_last ? '0 : beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (clear) begin
      beat_valid_q <= 1'b0;
    end else if (beat_valid || beat_valid_q) begin
      beat_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      beat_data_q <= beat_data;
      beat_last_q <= beat_last;
      beat_pair_q <= beat_index_q;
      beat_base_q <= ctx[beat_ctx].ring_base[beat_iter] +
          MEM_ADDR_W'(ctx[beat_ctx].slot_off[beat_iter]);
    end
  end

  // Queue the beat for memory and for the lag-0 tiles of the next iteration
  assign wr_in.addr = beat_base_q + MEM_ADDR_W'(beat_pair_q);
  assign wr_in.data = beat_data_q;
  assign wr_in.mark = beat_last_q;

  mfrb_fdmt_off_fifo #(
    .WIDTH($bits(wr_entry_t)),
    .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (beat_valid_q),
    .in_ready (wr_in_ready),
    .in_data  (wr_in),
    .out_valid(wr_head_valid),
    .out_ready(wr_issue),
    .out_data (wr_head),
    .level    (wr_level)
  );

  mfrb_fdmt_off_fifo #(
    .WIDTH    (AXI_DATA_W),
    .DEPTH    (CODE_DEPTH),
    .PIPELINED(1'b1)
  ) u_code_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (beat_valid_q),
    .in_ready (code_in_ready),
    .in_data  (beat_data_q),
    .out_valid(code_valid),
    .out_ready(code_ready),
    .out_data (code_data),
    .level    (code_level)
  );

  // Keep room for every row still in the lanes and the encoder
  assign room = (wr_level < WR_LEVEL_W'(WR_DEPTH - PIPE_SLACK)) &&
      (code_level < CODE_LEVEL_W'(CODE_DEPTH - PIPE_SLACK));
  assign ready_unused = wr_in_ready || code_in_ready;

  // Write the beats. Under halt no new beat is offered, but one already
  // offered is held until it is taken.
  assign off_mm_wr_valid = wr_head_valid && (wr_offer_q || !ctrl_all_halt);
  assign off_mm_wr_beat.addr = wr_head.addr;
  assign off_mm_wr_beat.data = wr_head.data;
  assign off_mm_wr_beat.strb = '1;
  assign off_mm_wr_beat.mark = wr_head.mark;
  assign wr_issue = off_mm_wr_valid && mm_off_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_offer_q <= 1'b0;
    end else if (clear) begin
      wr_offer_q <= 1'b0;
    end else if (off_mm_wr_valid || wr_offer_q) begin
      wr_offer_q <= off_mm_wr_valid && !mm_off_wr_ready;
    end
  end

  // Count marked beats still waiting for their completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_open_q <= '0;
    end else if (clear) begin
      marks_open_q <= '0;
    end else if ((wr_issue && wr_head.mark) != mm_off_wr_done) begin
      marks_open_q <= mm_off_wr_done ? marks_open_q - 1'b1 : marks_open_q + 1'b1;
    end
  end

  assign busy = pend_valid_q || pad_valid_q || beat_valid_q || wr_head_valid ||
      (marks_open_q != '0);
  assign quiet = !wr_offer_q && (marks_open_q == '0) && !beat_valid_q && !pad_valid_q;

endmodule
