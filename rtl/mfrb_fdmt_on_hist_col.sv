// FDMT history RAM column

module mfrb_fdmt_on_hist_col
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        hist_col_read,
  input  logic                        hist_col_write,
  input  logic       [HIST_ROW_W-1:0] hist_col_row,
  input  hist_line_t                  hist_col_wdata,
  output hist_line_t                  col_hist_rdata
);

  logic       [  HIST_COL_TILES-1:0] tile_ce_q;
  logic                              tile_we_q;
  logic       [HIST_TILE_ADDR_W-1:0] tile_addr_q;
  hist_line_t                        tile_wdata_q;
  logic       [     HIST_TILE_W-1:0] request_tile;
  logic       [     HIST_TILE_W-1:0] request_tile_q;
  logic                              read_q;
  hist_line_t [  HIST_COL_TILES-1:0] tile_rdata;

  logic                              read_a_q;
  logic       [     HIST_TILE_W-1:0] tile_a_q;
  hist_line_t [ HIST_COL_GROUPS-1:0] group_q;
  logic                              read_b_q;
  hist_line_t                        rdata_q;

  if (HIST_COL_TILES > 1) begin : g_tile_index
    assign request_tile = HIST_TILE_W'(hist_col_row >> HIST_TILE_ADDR_W);
  end else begin : g_one_tile
    assign request_tile = '0;
  end

  // Register the controls beside the column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_ce_q <= '0;
      read_q <= 1'b0;
    end else begin
      for (int tile = 0; tile < HIST_COL_TILES; tile++) begin
        tile_ce_q[tile] <= (hist_col_read || hist_col_write) && (request_tile == HIST_TILE_W'(tile));
      end
      read_q <= hist_col_read;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_col_read || hist_col_write) begin
      tile_we_q <= hist_col_write;
      tile_addr_q <= hist_col_row[HIST_TILE_ADDR_W-1:0];
      request_tile_q <= request_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_col_write) begin
      tile_wdata_q <= hist_col_wdata;
    end
  end

  // One single-port macro per tile
  for (genvar tile = 0; tile < HIST_COL_TILES; tile++) begin : g_tile
    mfrb_ram_sp #(
      .DEPTH(HIST_TILE_LINES),
      .WIDTH(HIST_LINE_BITS)
    ) u_ram (
      .clk  (clk),
      .en   (tile_ce_q[tile]),
      .we   (tile_we_q),
      .addr (tile_addr_q),
      .wdata(tile_wdata_q),
      .rdata(tile_rdata[tile])
    );
  end

  // Track the read through the two select stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_a_q <= 1'b0;
      read_b_q <= 1'b0;
    end else begin
      read_a_q <= read_q;
      read_b_q <= read_a_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      tile_a_q <= request_tile_q;
    end
  end

  // Select the tile within each group of eight
  for (genvar group = 0; group < HIST_COL_GROUPS; group++) begin : g_group
    always_ff @(posedge clk) begin
      if (read_a_q) begin
        for (int slot = 0; slot < HIST_GROUP_TILES; slot++) begin
          if ((group * HIST_GROUP_TILES + slot < HIST_COL_TILES) &&
              (32'(tile_a_q) == group * HIST_GROUP_TILES + slot)) begin
            group_q[group] <= tile_rdata[group*HIST_GROUP_TILES+slot];
          end
        end
      end
    end
  end

  // Select the group
  if (HIST_COL_GROUPS > 1) begin : g_groups
    logic [HIST_GROUP_W-1:0] group_b_q;

    always_ff @(posedge clk) begin
      if (read_a_q) begin
        group_b_q <= HIST_GROUP_W'(tile_a_q >> $clog2(HIST_GROUP_TILES));
      end
    end

    always_ff @(posedge clk) begin
      if (read_b_q) begin
        rdata_q <= group_q[group_b_q];
      end
    end
  end else begin : g_one_group
    always_ff @(posedge clk) begin
      if (read_b_q) begin
        rdata_q <= group_q[0];
      end
    end
  end

  assign col_hist_rdata = rdata_q;

endmodule
