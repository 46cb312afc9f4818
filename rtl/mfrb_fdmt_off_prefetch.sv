// Off-chip FDMT read prefetch buffer

module mfrb_fdmt_off_prefetch
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         clear,
  input  logic                         pair_we,
  input  logic        [      PF_W-1:0] pair_addr,
  input  off_pair_t                    pair_info,
  input  logic        [  PF_CNT_W-1:0] swept_pairs,
  input  logic                         run_valid,
  input  off_run_t                     run,
  output logic                         run_ready,
  input  logic                         mm_off_rd_valid,
  input  mm_rd_data_t                  mm_off_rd_data,
  input  logic                         code_valid,
  input  logic        [AXI_DATA_W-1:0] code_data,
  output logic                         code_ready,
  output logic                         rec_valid,
  output off_rec_t                     rec,
  input  logic                         rec_ready,
  output logic        [  PF_CNT_W-1:0] loaded_pairs,
  output logic                         busy
);

  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned REC_LEVEL_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(RING_TILES + 1);

  typedef logic [LANES-1:0][RING_TILES-1:0] tile_bits_t;

  // Data side
  logic       [      RUN_W-1:0]                             beat_q;
  logic                                                     data_valid_q;
  logic       [       PF_W-1:0]                             data_pair_q;
  logic       [      LAG_W-1:0]                             data_lag_q;
  logic       [ AXI_DATA_W-1:0]                             data_q;
  logic       [       PF_W-1:0]                             data_pair;
  off_pair_t                                                data_info;
  tile_bits_t                                               store_we;
  logic       [      LANES-1:0][RING_TILES-1:0][TILE_W-1:0] store_rdata;

  // Loader
  logic       [   PF_CNT_W-1:0]                             loaded_q;
  logic       [   PF_CNT_W-1:0]                             info_addr;
  logic                                                     info_fresh_q;
  off_pair_t                                                load_info;
  logic       [      LANES-1:0][   COUNT_W-1:0]             load_count;
  tile_bits_t                                               load_need;
  tile_bits_t [   PF_PAIRS-1:0]                             arrived_q;
  logic                                                     load;
  logic                                                     rec_room;
  logic                                                     load_valid_q;
  off_pair_t                                                load_info_q;
  logic       [      LANES-1:0][   COUNT_W-1:0]             load_count_q;
  logic       [ AXI_DATA_W-1:0]                             load_code_q;
  logic                                                     rec_push;
  off_rec_t                                                 rec_in;
  logic       [REC_LEVEL_W-1:0]                             rec_level;
  logic                                                     data_unused;
  logic                                                     rec_ready_in;

  // Place each beat of a run at its pair
  assign data_pair = run.pair + PF_W'(beat_q);
  assign run_ready = mm_off_rd_valid && (beat_q == run.beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      data_valid_q <= 1'b0;
    end else if (clear) begin
      beat_q <= '0;
      data_valid_q <= 1'b0;
    end else if (mm_off_rd_valid || data_valid_q) begin
      data_valid_q <= mm_off_rd_valid;
      if (mm_off_rd_valid) begin
        beat_q <= run_ready ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mm_off_rd_valid) begin
      data_pair_q <= data_pair;
      data_lag_q <= run.lag;
      data_q <= mm_off_rd_data.data;
    end
  end

  // Keep a copy of the pair table for each reader
  mfrb_ram_1r1w #(
    .DEPTH(PF_PAIRS),
    .WIDTH($bits(off_pair_t))
  ) u_data_info (
    .clk  (clk),
    .re   (mm_off_rd_valid),
    .raddr(data_pair),
    .rdata(data_info),
    .we   (pair_we),
    .waddr(pair_addr),
    .wdata(pair_info)
  );

  mfrb_ram_1r1w #(
    .DEPTH(PF_PAIRS),
    .WIDTH($bits(off_pair_t))
  ) u_load_info (
    .clk  (clk),
    .re   (1'b1),
    .raddr(PF_W'(info_addr)),
    .rdata(load_info),
    .we   (pair_we),
    .waddr(pair_addr),
    .wdata(pair_info)
  );

  // Write each half of a beat into the tile of its row, when that row
  // needs the lag. A beat serves two rows whose lags can differ.
  always_comb begin
    store_we = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < RING_TILES; t++) begin
        store_we[l][t] = data_valid_q && (data_lag_q >= data_info.first[l]) &&
            (data_lag_q <= data_info.final_lag[l]) &&
            (data_lag_q - data_info.first[l] == LAG_W'(t));
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_row
    for (genvar t = 0; t < RING_TILES; t++) begin : g_tile
      mfrb_ram_1r1w #(
        .DEPTH(PF_PAIRS),
        .WIDTH(TILE_W)
      ) u_store (
        .clk  (clk),
        .re   (load),
        .raddr(PF_W'(loaded_q)),
        .rdata(store_rdata[l][t]),
        .we   (store_we[l][t]),
        .waddr(data_pair_q),
        .wdata(data_q[l*TILE_W+:TILE_W])
      );
    end
  end

  // Load a pair once the sweep has published it, every tile it needs has
  // arrived and its lag-0 tiles are there
  assign info_addr = loaded_q + PF_CNT_W'(load);

  always_comb begin
    load_need = '0;
    for (int l = 0; l < LANES; l++) begin
      if (load_info.final_lag[l] >= load_info.first[l]) begin
        load_count[l] = COUNT_W'(load_info.final_lag[l] - load_info.first[l] + 1'b1);
      end else begin
        load_count[l] = '0;
      end
      for (int t = 0; t < RING_TILES; t++) begin
        load_need[l][t] = COUNT_W'(t) < load_count[l];
      end
    end
  end

  assign rec_room = 32'(rec_level) + 32'(load_valid_q) < REC_DEPTH;
  assign load = info_fresh_q && code_valid && rec_room &&
      ((arrived_q[PF_W'(loaded_q)] & load_need) == load_need);
  assign code_ready = load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (clear) begin
      loaded_q <= '0;
    end else if (load) begin
      loaded_q <= info_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_fresh_q <= 1'b0;
      load_valid_q <= 1'b0;
    end else if (clear) begin
      info_fresh_q <= 1'b0;
      load_valid_q <= 1'b0;
    end else if (info_fresh_q != (swept_pairs != info_addr) || load || load_valid_q) begin
      info_fresh_q <= swept_pairs != info_addr;
      load_valid_q <= load;
    end
  end

  // Mark tiles as they arrive and free them as they load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else if (clear) begin
      arrived_q <= '0;
    end else if (load || data_valid_q) begin
      if (load) begin
        arrived_q[PF_W'(loaded_q)] <= '0;
      end
      if (data_valid_q) begin
        arrived_q[data_pair_q] <= arrived_q[data_pair_q] | store_we;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      load_info_q  <= load_info;
      load_count_q <= load_count;
      load_code_q  <= code_data;
    end
  end

  // Assemble the record, tiles beyond the needed lags read as zero
  always_comb begin
    rec_in.last  = load_info_q.last;
    rec_in.first = load_info_q.first;
    for (int l = 0; l < LANES; l++) begin
      rec_in.lag0[l] = load_code_q[l*TILE_W+:TILE_W];
      for (int t = 0; t < RING_TILES; t++) begin
        rec_in.ring[l][t] = (COUNT_W'(t) < load_count_q[l]) ? store_rdata[l][t] : '0;
      end
    end
  end

  assign rec_push = load_valid_q;
  // A failed read is used as it arrives, and the run length gives the last beat
  assign data_unused = mm_off_rd_data.err || mm_off_rd_data.last || run_valid || rec_ready_in ||
      data_info.last || (|load_info_q.final_lag);

  // On the pipelined read the output stage holds six entries, more than the
  // queue, so the queue sits in flops and has no RAM.
  mfrb_fdmt_off_fifo #(
    .WIDTH    ($bits(off_rec_t)),
    .DEPTH    (REC_DEPTH),
    .PIPELINED(1'b1)
  ) u_rec_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (rec_push),
    .in_ready (rec_ready_in),
    .in_data  (rec_in),
    .out_valid(rec_valid),
    .out_ready(rec_ready),
    .out_data (rec),
    .level    (rec_level)
  );

  assign loaded_pairs = loaded_q;
  assign busy = data_valid_q || load_valid_q || rec_valid || (swept_pairs != loaded_q);

endmodule
