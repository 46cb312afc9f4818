// FDMT sub-band record queue

module mfrb_fdmt_on_subq
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
#(
  parameter int unsigned STEP = 1
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     ctrl_all_clear,
  input  logic                     seq_subq_start,
  input  logic     [SUB_IDX_W-1:0] seq_subq_base,
  input  logic     [SUB_IDX_W-1:0] seq_subq_entries,
  output logic                     subq_seq_valid,
  output sub_rec_t                 subq_seq_rec,
  input  logic                     seq_subq_pop,
  output logic                     subq_seq_done
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [SUB_IDX_W-1:0] INDEX_STEP = SUB_IDX_W'(STEP);

  logic                         fetch_active_q;
  logic     [    SUB_IDX_W-1:0] fetch_index_q;
  logic     [    SUB_IDX_W-1:0] fetch_ordinal_q;
  logic     [    SUB_IDX_W-1:0] fetch_left_q;
  logic                         fetch_go;

  logic                         rom_valid_q;
  logic     [    SUB_IDX_W-1:0] rom_ordinal_q;
  logic     [      COUNT_W-1:0] rom_count_q;
  logic     [   INIT_ROW_W-1:0] rom_first_q;
  logic     [      COUNT_W-1:0] rom_count_odd_q;
  logic     [   INIT_ROW_W-1:0] rom_first_odd_q;
  logic     [      SPLIT_W-1:0] rom_start_q;
  logic     [      SPLIT_W-1:0] rom_ratio_q;
  sub_rec_t                     rom_rec;

  sub_rec_t                     queue_mem_q     [QUEUE_DEPTH];
  logic     [  QUEUE_PTR_W-1:0] queue_wr_q;
  logic     [  QUEUE_PTR_W-1:0] queue_rd_q;
  logic     [QUEUE_LEVEL_W-1:0] queue_level_q;
  logic                         queue_push;
  logic                         queue_pop;
  logic     [QUEUE_LEVEL_W-1:0] queue_reserved;

  // Reserve a queue entry for every lookup in flight
  assign queue_reserved = queue_level_q + QUEUE_LEVEL_W'(rom_valid_q);
  assign fetch_go = fetch_active_q && (queue_reserved < QUEUE_LEVEL_W'(QUEUE_DEPTH - 1));

  // Step through the table entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_index_q <= '0;
      fetch_ordinal_q <= '0;
      fetch_left_q <= '0;
    end else if (ctrl_all_clear) begin
      fetch_active_q <= 1'b0;
      fetch_index_q <= '0;
      fetch_ordinal_q <= '0;
      fetch_left_q <= '0;
    end else if (seq_subq_start) begin
      fetch_active_q <= seq_subq_entries != '0;
      fetch_index_q <= seq_subq_base;
      fetch_ordinal_q <= '0;
      fetch_left_q <= seq_subq_entries;
    end else if (fetch_go) begin
      fetch_active_q <= fetch_left_q != SUB_IDX_W'(1);
      fetch_index_q <= fetch_index_q + INDEX_STEP;
      fetch_ordinal_q <= fetch_ordinal_q + 1'b1;
      fetch_left_q <= fetch_left_q - 1'b1;
    end
  end

  // Look up the tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rom_valid_q <= 1'b0;
    end else if (ctrl_all_clear || seq_subq_start) begin
      rom_valid_q <= 1'b0;
    end else begin
      rom_valid_q <= fetch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_go) begin
      rom_ordinal_q <= fetch_ordinal_q;
      rom_count_q   <= COUNT_W'(SUB_ROW_COUNT[fetch_index_q]);
      rom_first_q   <= INIT_ROW_W'(SUB_ROW_FIRST[fetch_index_q]);
      rom_start_q   <= SPLIT_W'(SUB_SPLIT_START[fetch_index_q]);
      rom_ratio_q   <= SPLIT_W'(SUB_SPLIT_RATIO[fetch_index_q]);
      if (STEP > 1) begin
        rom_count_odd_q <= COUNT_W'(SUB_ROW_COUNT[fetch_index_q+1'b1]);
        rom_first_odd_q <= INIT_ROW_W'(SUB_ROW_FIRST[fetch_index_q+1'b1]);
      end else begin
        rom_count_odd_q <= '0;
        rom_first_odd_q <= '0;
      end
    end
  end

  // Derive the accumulator steps
  always_comb begin
    rom_rec.ordinal = rom_ordinal_q;
    rom_rec.count = rom_count_q;
    rom_rec.first = rom_first_q;
    rom_rec.count_odd = rom_count_odd_q;
    rom_rec.first_odd = rom_first_odd_q;
    rom_rec.split_start = rom_start_q;
    rom_rec.split_second = rom_start_q + rom_ratio_q;
    rom_rec.split_third = rom_start_q + {rom_ratio_q[SPLIT_W-2:0], 1'b0};
    rom_rec.ratio = rom_ratio_q;
    rom_rec.ratio_twice = {rom_ratio_q[SPLIT_W-2:0], 1'b0};
  end

  // Hold the records
  assign queue_push = rom_valid_q;
  assign queue_pop  = seq_subq_pop && (queue_level_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_level_q <= '0;
    end else if (ctrl_all_clear || seq_subq_start) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_level_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      if (queue_push != queue_pop) begin
        queue_level_q <= queue_push ? queue_level_q + 1'b1 : queue_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_mem_q[queue_wr_q] <= rom_rec;
    end
  end

  assign subq_seq_valid = queue_level_q != '0;
  assign subq_seq_rec   = queue_mem_q[queue_rd_q];
  assign subq_seq_done  = !fetch_active_q && !rom_valid_q && (queue_level_q == '0);

endmodule
