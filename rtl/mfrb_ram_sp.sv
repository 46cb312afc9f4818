// Single-port RAM wrapper

module mfrb_ram_sp #(
  parameter  int unsigned DEPTH        = 256,
  parameter  int unsigned WIDTH        = 32,
  parameter  bit          PIPELINED    = 1'b0,
  localparam int unsigned ADDR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned READ_LATENCY = PIPELINED ? 4 : 1
) (
  input  logic                  clk,
  input  logic                  en,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] addr,
  input  logic [     WIDTH-1:0] wdata,
  output logic [     WIDTH-1:0] rdata
);

  // A read returns data READ_LATENCY cycles after en with we low. Without
  // PIPELINED a write cycle leaves rdata undefined, with it rdata holds until
  // the next read returns. A pipelined RAM registers its inputs once per group
  // of up to eight macros and its read data beside each group, then selects
  // the group in a second register. Each 32-bit slice of the read word has
  // its own copy of the row select, the group select and their enables, so no
  // register drives more than one group or one slice. Its flop view has the
  // same latency. A RAM that is not pipelined keeps a copy of its read row
  // per macro column.

  // Tile arrays over 4,096 bits onto macros in synthesis
`ifdef MFRB_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // ASAP7 one-port macros
  typedef enum int unsigned {
    MACRO_2048X39,
    MACRO_256X256,
    MACRO_256X128,
    MACRO_256X64,
    MACRO_256X32,
    MACRO_128X64,
    MACRO_COUNT
  } macro_e;

  function automatic int unsigned macro_depth(macro_e kind);
    case (kind)
      MACRO_2048X39: return 2048;
      MACRO_128X64:  return 128;
      default:       return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e kind);
    case (kind)
      MACRO_2048X39: return 39;
      MACRO_256X256: return 256;
      MACRO_256X128: return 128;
      MACRO_256X64:  return 64;
      MACRO_256X32:  return 32;
      default:       return 64;
    endcase
  endfunction

  // Area in units of 0.01 um2, from the macro LEF sizes
  function automatic longint unsigned macro_area(macro_e kind);
    case (kind)
      MACRO_2048X39: return 338_698;
      MACRO_256X256: return 279_300;
      MACRO_256X128: return 140_448;
      MACRO_256X64:  return 70_224;
      MACRO_256X32:  return 35_112;
      default:       return 36_115;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic longint unsigned tiling_area(macro_e kind);
    return macro_area(kind) * ceil_div(DEPTH, macro_depth(kind)) *
        ceil_div(WIDTH, macro_width(kind));
  endfunction

  // Pick the macro whose tiling has the least area
  function automatic macro_e pick_macro();
    macro_e best = MACRO_2048X39;
    for (int unsigned kind = 1; kind < MACRO_COUNT; kind++) begin
      if (tiling_area(macro_e'(kind)) < tiling_area(best)) begin
        best = macro_e'(kind);
      end
    end
    return best;
  endfunction

  if (USE_MACROS) begin : g_macro
    localparam macro_e KIND = pick_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int unsigned COLS = ceil_div(WIDTH, TILE_WIDTH);
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDR_WIDTH = TILE_ADDR_WIDTH + ROW_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLS * TILE_WIDTH;
    localparam int unsigned GROUP_MACROS = 8;
    localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 0;
    localparam int unsigned GROUP_ROW_LIMIT = (COLS >= GROUP_MACROS) ? 0 :
        $clog2(GROUP_MACROS / COLS + 1) - 1;
    localparam int unsigned GROUP_ROW_BITS = (GROUP_ROW_LIMIT < ROW_BITS) ? GROUP_ROW_LIMIT : ROW_BITS;
    localparam int unsigned GROUP_ROWS = 1 << GROUP_ROW_BITS;
    localparam int unsigned LOCAL_WIDTH = (GROUP_ROW_BITS > 0) ? GROUP_ROW_BITS : 1;
    localparam int unsigned GROUPS = ceil_div(ROWS, GROUP_ROWS);
    localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1;
    localparam int unsigned SLICE_BITS = 32;
    localparam int unsigned SLICES = ceil_div(PADDED_WIDTH, SLICE_BITS);

    logic [WIDE_ADDR_WIDTH-1:0]                      addr_wide;
    logic [      ROW_WIDTH-1:0]                      row_select;
    logic [   PADDED_WIDTH-1:0]                      wdata_padded;
    logic [           ROWS-1:0]                      row_enable;
    logic [           ROWS-1:0]                      row_write;
    logic [           ROWS-1:0][TILE_ADDR_WIDTH-1:0] row_addr;
    logic [           ROWS-1:0][   PADDED_WIDTH-1:0] row_wdata;
    logic [           ROWS-1:0][   PADDED_WIDTH-1:0] row_rdata;
    logic [   PADDED_WIDTH-1:0]                      rdata_padded;

    // Split the address into row and tile address
    assign addr_wide = WIDE_ADDR_WIDTH'(addr);
    assign row_select = (ROWS > 1) ? addr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign wdata_padded = PADDED_WIDTH'(wdata);

    if (PIPELINED) begin : g_pipe
      logic [ GROUPS-1:0]                      group_enable_q;
      logic [ GROUPS-1:0]                      group_write_q;
      logic [ GROUPS-1:0][WIDE_ADDR_WIDTH-1:0] group_addr_q;
      logic [ GROUPS-1:0][   PADDED_WIDTH-1:0] group_wdata_q;
      logic [ GROUPS-1:0][   PADDED_WIDTH-1:0] group_rdata_q;
      logic [        1:0]                      read_valid_q;
      logic [GROUP_WIDTH-1:0]                  group_select;
      logic [PADDED_WIDTH-1:0]                 rdata_q;
      logic [ROW_WIDTH-1:0]                    row_unused;

      if (GROUPS > GROUP_MACROS) begin : g_groups_check
        $error("a pipelined RAM of more than eight macro groups must be split by its user");
      end

      // Find the group of the request
      // The group registers keep the whole address, so the low row bits are
      // decoded beside each group.
      assign row_unused = row_select;

      if (GROUP_ROW_BITS < ROW_BITS) begin : g_select
        assign group_select = GROUP_WIDTH'(row_select[ROW_WIDTH-1:GROUP_ROW_BITS]);
      end else begin : g_single
        assign group_select = '0;
      end

      // Track each read to the final select
      always_ff @(posedge clk) begin
        read_valid_q <= {read_valid_q[0], en && !we};
      end

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        localparam int unsigned FIRST_ROW = group * GROUP_ROWS;
        localparam int unsigned LAST_ROW = (FIRST_ROW + GROUP_ROWS < ROWS) ?
            FIRST_ROW + GROUP_ROWS - 1 : ROWS - 1;
        logic                                    hit;
        logic                                    group_read;
        logic [GROUP_ROWS-1:0][PADDED_WIDTH-1:0] local_rdata;
        logic [LOCAL_WIDTH-1:0]                  local_row;

        assign hit = en && (group_select == GROUP_WIDTH'(group));

        // Register the request beside the group
        always_ff @(posedge clk) begin
          group_enable_q[group] <= hit;
        end

        always_ff @(posedge clk) begin
          if (hit) begin
            group_write_q[group] <= we;
            group_addr_q[group]  <= addr_wide;
            group_wdata_q[group] <= wdata_padded;
          end
        end

        assign group_read = group_enable_q[group] && !group_write_q[group];
        assign local_row = (GROUP_ROW_BITS > 0) ?
            LOCAL_WIDTH'(group_addr_q[group][TILE_ADDR_WIDTH+:LOCAL_WIDTH]) : '0;

        for (genvar slot = 0; slot < GROUP_ROWS; slot++) begin : g_slot
          if (FIRST_ROW + slot < ROWS) begin : g_used
            assign local_rdata[slot] = row_rdata[FIRST_ROW+slot];
          end else begin : g_empty
            assign local_rdata[slot] = '0;
          end
        end

        // Register the read data beside the group, one slice at a time
        for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
          localparam int unsigned LOW = slice * SLICE_BITS;
          localparam int unsigned SIZE = (LOW + SLICE_BITS <= PADDED_WIDTH) ?
              SLICE_BITS : PADDED_WIDTH - LOW;
          logic slice_read_q;

          // Keep one enable per slice. Synthesis would merge the equal copies
          // and bring back the single register that drove the whole word.
          (* keep *)
          always_ff @(posedge clk) begin
            slice_read_q <= group_read;
          end

          if (GROUP_ROW_BITS > 0) begin : g_rows
            logic [LOCAL_WIDTH-1:0] slice_row_q;

            // Copy the row select per slice, kept for the same reason
            (* keep *)
            always_ff @(posedge clk) begin
              if (group_read) begin
                slice_row_q <= local_row;
              end
            end

            always_ff @(posedge clk) begin
              if (slice_read_q) begin
                group_rdata_q[group][LOW+:SIZE] <= local_rdata[slice_row_q][LOW+:SIZE];
              end
            end
          end else begin : g_one_row
            always_ff @(posedge clk) begin
              if (slice_read_q) begin
                group_rdata_q[group][LOW+:SIZE] <= local_rdata[0][LOW+:SIZE];
              end
            end
          end
        end

        for (genvar row = FIRST_ROW; row <= LAST_ROW; row++) begin : g_row
          assign row_enable[row] = group_enable_q[group] &&
              (local_row == LOCAL_WIDTH'(row - FIRST_ROW));
          assign row_write[row] = group_write_q[group];
          assign row_addr[row] = group_addr_q[group][TILE_ADDR_WIDTH-1:0];
          assign row_wdata[row] = group_wdata_q[group];
        end
      end

      // Select the group in a second register, one slice at a time
      if (GROUPS > 1) begin : g_groups
        logic [1:0][GROUP_WIDTH-1:0] read_group_q;

        // Follow the group of each read
        always_ff @(posedge clk) begin
          if (en && !we) begin
            read_group_q[0] <= group_select;
          end
          if (read_valid_q[0]) begin
            read_group_q[1] <= read_group_q[0];
          end
        end

        for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
          localparam int unsigned LOW = slice * SLICE_BITS;
          localparam int unsigned SIZE = (LOW + SLICE_BITS <= PADDED_WIDTH) ?
              SLICE_BITS : PADDED_WIDTH - LOW;
          logic                   final_valid_q;
          logic [GROUP_WIDTH-1:0] final_group_q;

          (* keep *)
          always_ff @(posedge clk) begin
            final_valid_q <= read_valid_q[1];
          end

          (* keep *)
          always_ff @(posedge clk) begin
            if (read_valid_q[1]) begin
              final_group_q <= read_group_q[1];
            end
          end

          always_ff @(posedge clk) begin
            if (final_valid_q) begin
              rdata_q[LOW+:SIZE] <= group_rdata_q[final_group_q][LOW+:SIZE];
            end
          end
        end
      end else begin : g_one_group
        for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
          localparam int unsigned LOW = slice * SLICE_BITS;
          localparam int unsigned SIZE = (LOW + SLICE_BITS <= PADDED_WIDTH) ?
              SLICE_BITS : PADDED_WIDTH - LOW;
          logic final_valid_q;

          (* keep *)
          always_ff @(posedge clk) begin
            final_valid_q <= read_valid_q[1];
          end

          always_ff @(posedge clk) begin
            if (final_valid_q) begin
              rdata_q[LOW+:SIZE] <= group_rdata_q[0][LOW+:SIZE];
            end
          end
        end
      end

      assign rdata_padded = rdata_q;
    end else begin : g_direct
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign row_enable[row] = en && (row_select == ROW_WIDTH'(row));
        assign row_write[row] = we;
        assign row_addr[row] = addr_wide[TILE_ADDR_WIDTH-1:0];
        assign row_wdata[row] = wdata_padded;
      end

      // Select the row that was read, one macro column at a time
      for (genvar col = 0; col < COLS; col++) begin : g_col_select
        localparam int unsigned LOW = col * TILE_WIDTH;
        logic [ROW_WIDTH-1:0] read_row_q;

        // Keep one row register per column. Synthesis would merge the equal
        // copies into one register that drives the row mux of the whole word.
        (* keep *)
        always_ff @(posedge clk) begin
          if (en && !we) begin
            read_row_q <= row_select;
          end
        end

        assign rdata_padded[LOW+:TILE_WIDTH] = row_rdata[read_row_q][LOW+:TILE_WIDTH];
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          MACRO_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X128: begin : g_256x128
            fakeram_256x128 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X64: begin : g_256x64
            fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (row_write[row]),
              .addr_in(row_addr[row]),
              .wd_in  (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    assign rdata = rdata_padded[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_pad
      logic [PADDED_WIDTH-WIDTH-1:0] pad_unused;

      // Drop the padding bits of the last column
      assign pad_unused = rdata_padded[PADDED_WIDTH-1:WIDTH];
    end

  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    if (PIPELINED) begin : g_pipe
      logic                  enable_q;
      logic                  write_q;
      logic [ADDR_WIDTH-1:0] addr_q;
      logic [     WIDTH-1:0] wdata_q;
      logic [           1:0] read_valid_q;
      logic [           2:0][WIDTH-1:0] data_q;

      // Register the request
      always_ff @(posedge clk) begin
        enable_q <= en;
      end

      always_ff @(posedge clk) begin
        if (en) begin
          write_q <= we;
          addr_q  <= addr;
          wdata_q <= wdata;
        end
      end

      // Write
      always_ff @(posedge clk) begin
        if (enable_q && write_q) begin
          mem[addr_q] <= wdata_q;
        end
      end

      // Read, then delay to the latency of the macro view
      always_ff @(posedge clk) begin
        read_valid_q <= {read_valid_q[0], enable_q && !write_q};
      end

      always_ff @(posedge clk) begin
        if (enable_q && !write_q) begin
          data_q[0] <= mem[addr_q];
        end
        if (read_valid_q[0]) begin
          data_q[1] <= data_q[0];
        end
        if (read_valid_q[1]) begin
          data_q[2] <= data_q[1];
        end
      end

      assign rdata = data_q[2];

    end else begin : g_direct
      // Write
      always_ff @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      // Read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
