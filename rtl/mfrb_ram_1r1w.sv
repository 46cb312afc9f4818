// Two-port RAM wrapper, one read and one write port

module mfrb_ram_1r1w #(
  parameter  int unsigned DEPTH            = 256,
  parameter  int unsigned WIDTH            = 32,
  parameter  bit          PIPELINED        = 1'b0,
  parameter  bit          REGISTER_WRITE   = 1'b1,
  parameter  int unsigned EXPECTED_LATENCY = 0,
  localparam int unsigned ADDR_WIDTH       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned READ_LATENCY     = PIPELINED ? 4 : 1
) (
  input  logic                  clk,
  input  logic                  re,
  input  logic [ADDR_WIDTH-1:0] raddr,
  output logic [     WIDTH-1:0] rdata,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] waddr,
  input  logic [     WIDTH-1:0] wdata
);

  // A read returns data READ_LATENCY cycles after re, and rdata holds until
  // the next read returns. A read and a write to the same address in the same
  // cycle return the old data. A pipelined RAM registers its inputs once per
  // group of up to eight macros and its read data beside each group, then
  // selects the group in a second register. Each 32-bit slice of the read
  // word has its own copy of the row select, the group select and their
  // enables, so no register drives more than one group or one slice. Its
  // flop view has the same latency. A RAM that is not pipelined keeps a copy
  // of its read row per macro column.
  //
  // A pipelined RAM with REGISTER_WRITE clear takes its write enable, address
  // and data from registers of its user, which can then share one data
  // register among several RAMs. Its write lands one cycle earlier, so a read
  // in the same cycle as a write to the same address returns the new data.
  // A user that keeps its own copy of the read latency passes it as
  // EXPECTED_LATENCY, and elaboration stops if the two differ.

  // Check the options
  if ((EXPECTED_LATENCY != 0) && (EXPECTED_LATENCY != READ_LATENCY)) begin : g_latency_check
    $error(
        "EXPECTED_LATENCY %0d differs from the read latency %0d", EXPECTED_LATENCY, READ_LATENCY
    );
  end

  if (!PIPELINED && !REGISTER_WRITE) begin : g_write_check
    $error("only a pipelined RAM registers its writes, so REGISTER_WRITE must stay set");
  end

  // Tile arrays over 4,096 bits onto macros in synthesis
`ifdef MFRB_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // ASAP7 register file macros
  typedef enum int unsigned {
    MACRO_128X64,
    MACRO_64X64,
    MACRO_32X46,
    MACRO_COUNT
  } macro_e;

  function automatic int unsigned macro_depth(macro_e kind);
    case (kind)
      MACRO_128X64: return 128;
      MACRO_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e kind);
    case (kind)
      MACRO_32X46: return 46;
      default:     return 64;
    endcase
  endfunction

  // Area in units of 0.01 um2, from the macro LEF sizes
  function automatic longint unsigned macro_area(macro_e kind);
    case (kind)
      MACRO_128X64: return 28_090;
      MACRO_64X64:  return 23_408;
      default:      return 10_214;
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
    macro_e best = MACRO_128X64;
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
    localparam int unsigned GROUP_ROW_LIMIT = (COLS >= GROUP_MACROS) ? 0 : $clog2(
        GROUP_MACROS / COLS + 1
    ) - 1;
    localparam int unsigned GROUP_ROW_BITS = (GROUP_ROW_LIMIT < ROW_BITS) ? GROUP_ROW_LIMIT : ROW_BITS;
    localparam int unsigned GROUP_ROWS = 1 << GROUP_ROW_BITS;
    localparam int unsigned LOCAL_WIDTH = (GROUP_ROW_BITS > 0) ? GROUP_ROW_BITS : 1;
    localparam int unsigned GROUPS = ceil_div(ROWS, GROUP_ROWS);
    localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1;
    localparam int unsigned SLICE_BITS = 32;
    localparam int unsigned SLICES = ceil_div(PADDED_WIDTH, SLICE_BITS);

    logic [WIDE_ADDR_WIDTH-1:0]                      raddr_wide;
    logic [WIDE_ADDR_WIDTH-1:0]                      waddr_wide;
    logic [      ROW_WIDTH-1:0]                      read_row;
    logic [      ROW_WIDTH-1:0]                      write_row;
    logic [   PADDED_WIDTH-1:0]                      wdata_padded;
    logic [           ROWS-1:0]                      row_read;
    logic [           ROWS-1:0][TILE_ADDR_WIDTH-1:0] row_raddr;
    logic [           ROWS-1:0]                      row_write;
    logic [           ROWS-1:0][TILE_ADDR_WIDTH-1:0] row_waddr;
    logic [           ROWS-1:0][   PADDED_WIDTH-1:0] row_wdata;
    logic [           ROWS-1:0][   PADDED_WIDTH-1:0] row_rdata;
    logic [   PADDED_WIDTH-1:0]                      rdata_padded;

    // Split the addresses into row and tile address
    assign raddr_wide = WIDE_ADDR_WIDTH'(raddr);
    assign waddr_wide = WIDE_ADDR_WIDTH'(waddr);
    assign read_row = (ROWS > 1) ? raddr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign write_row = (ROWS > 1) ? waddr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign wdata_padded = PADDED_WIDTH'(wdata);

    if (PIPELINED) begin : g_pipe
      logic [      GROUPS-1:0]                      group_read_q;
      logic [      GROUPS-1:0][WIDE_ADDR_WIDTH-1:0] group_raddr_q;
      logic [      GROUPS-1:0]                      group_write;
      logic [      GROUPS-1:0][WIDE_ADDR_WIDTH-1:0] group_waddr;
      logic [      GROUPS-1:0][   PADDED_WIDTH-1:0] group_wdata;
      logic [      GROUPS-1:0][   PADDED_WIDTH-1:0] group_rdata_q;
      logic [             1:0]                      read_valid_q;
      logic [ GROUP_WIDTH-1:0]                      read_group;
      logic [ GROUP_WIDTH-1:0]                      write_group;
      logic [PADDED_WIDTH-1:0]                      rdata_q;
      logic [   ROW_WIDTH-1:0]                      read_row_unused;
      logic [   ROW_WIDTH-1:0]                      write_row_unused;

      if (GROUPS > GROUP_MACROS) begin : g_groups_check
        $error("a pipelined RAM of more than eight macro groups must be split by its user");
      end

      // Find the group of each request
      // The group registers keep the whole addresses, so the low row bits
      // are decoded beside each group.
      assign read_row_unused  = read_row;
      assign write_row_unused = write_row;

      if (GROUP_ROW_BITS < ROW_BITS) begin : g_select
        assign read_group  = GROUP_WIDTH'(read_row[ROW_WIDTH-1:GROUP_ROW_BITS]);
        assign write_group = GROUP_WIDTH'(write_row[ROW_WIDTH-1:GROUP_ROW_BITS]);
      end else begin : g_single
        assign read_group  = '0;
        assign write_group = '0;
      end

      // Track each read to the final select
      always_ff @(posedge clk) begin
        read_valid_q <= {read_valid_q[0], re};
      end

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        localparam int unsigned FIRST_ROW = group * GROUP_ROWS;
        localparam int unsigned LAST_ROW = (FIRST_ROW + GROUP_ROWS < ROWS) ?
            FIRST_ROW + GROUP_ROWS - 1 : ROWS - 1;
        logic                                     read_hit;
        logic                                     write_hit;
        logic [ GROUP_ROWS-1:0][PADDED_WIDTH-1:0] local_rdata;
        logic [LOCAL_WIDTH-1:0]                   local_read_row;
        logic [LOCAL_WIDTH-1:0]                   local_write_row;

        assign read_hit  = re && (read_group == GROUP_WIDTH'(group));
        assign write_hit = we && (write_group == GROUP_WIDTH'(group));

        // Register the requests beside the group
        always_ff @(posedge clk) begin
          group_read_q[group] <= read_hit;
        end

        always_ff @(posedge clk) begin
          if (read_hit) begin
            group_raddr_q[group] <= raddr_wide;
          end
        end

        if (REGISTER_WRITE) begin : g_write_reg
          logic                       write_q;
          logic [WIDE_ADDR_WIDTH-1:0] waddr_q;
          logic [   PADDED_WIDTH-1:0] wdata_q;

          always_ff @(posedge clk) begin
            write_q <= write_hit;
          end

          always_ff @(posedge clk) begin
            if (write_hit) begin
              waddr_q <= waddr_wide;
              wdata_q <= wdata_padded;
            end
          end

          assign group_write[group] = write_q;
          assign group_waddr[group] = waddr_q;
          assign group_wdata[group] = wdata_q;
        end else begin : g_write_direct
          assign group_write[group] = write_hit;
          assign group_waddr[group] = waddr_wide;
          assign group_wdata[group] = wdata_padded;
        end

        assign local_read_row = (GROUP_ROW_BITS > 0) ?
            LOCAL_WIDTH'(group_raddr_q[group][TILE_ADDR_WIDTH+:LOCAL_WIDTH]) : '0;
        assign local_write_row = (GROUP_ROW_BITS > 0) ?
            LOCAL_WIDTH'(group_waddr[group][TILE_ADDR_WIDTH+:LOCAL_WIDTH]) : '0;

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
            slice_read_q <= group_read_q[group];
          end

          if (GROUP_ROW_BITS > 0) begin : g_rows
            logic [LOCAL_WIDTH-1:0] slice_row_q;

            // Copy the row select per slice, kept for the same reason
            (* keep *)
            always_ff @(posedge clk) begin
              if (group_read_q[group]) begin
                slice_row_q <= local_read_row;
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
          assign row_read[row] = group_read_q[group] &&
              (local_read_row == LOCAL_WIDTH'(row - FIRST_ROW));
          assign row_raddr[row] = group_raddr_q[group][TILE_ADDR_WIDTH-1:0];
          assign row_write[row] = group_write[group] &&
              (local_write_row == LOCAL_WIDTH'(row - FIRST_ROW));
          assign row_waddr[row] = group_waddr[group][TILE_ADDR_WIDTH-1:0];
          assign row_wdata[row] = group_wdata[group];
        end
      end

      // Select the group in a second register, one slice at a time
      if (GROUPS > 1) begin : g_groups
        logic [1:0][GROUP_WIDTH-1:0] read_group_q;

        // Follow the group of each read
        always_ff @(posedge clk) begin
          if (re) begin
            read_group_q[0] <= read_group;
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
        assign row_read[row]  = re && (read_row == ROW_WIDTH'(row));
        assign row_raddr[row] = raddr_wide[TILE_ADDR_WIDTH-1:0];
        assign row_write[row] = we && (write_row == ROW_WIDTH'(row));
        assign row_waddr[row] = waddr_wide[TILE_ADDR_WIDTH-1:0];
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
          if (re) begin
            read_row_q <= read_row;
          end
        end

        assign rdata_padded[LOW+:TILE_WIDTH] = row_rdata[read_row_q][LOW+:TILE_WIDTH];
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          MACRO_128X64: begin : g_128x64
            fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[row]),
              .raddr_in (row_raddr[row]),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write[row]),
              .waddr_in (row_waddr[row]),
              .wdata_in (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          MACRO_64X64: begin : g_64x64
            fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[row]),
              .raddr_in (row_raddr[row]),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write[row]),
              .waddr_in (row_waddr[row]),
              .wdata_in (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          MACRO_32X46: begin : g_32x46
            fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[row]),
              .raddr_in (row_raddr[row]),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write[row]),
              .waddr_in (row_waddr[row]),
              .wdata_in (row_wdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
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
      logic                             read_q;
      logic [ADDR_WIDTH-1:0]            raddr_q;
      logic                             write_en;
      logic [ADDR_WIDTH-1:0]            write_addr;
      logic [     WIDTH-1:0]            write_data;
      logic [           1:0]            read_valid_q;
      logic [           2:0][WIDTH-1:0] data_q;

      // Register the requests
      always_ff @(posedge clk) begin
        read_q <= re;
      end

      always_ff @(posedge clk) begin
        if (re) begin
          raddr_q <= raddr;
        end
      end

      if (REGISTER_WRITE) begin : g_write_reg
        logic                  write_q;
        logic [ADDR_WIDTH-1:0] waddr_q;
        logic [     WIDTH-1:0] wdata_q;

        always_ff @(posedge clk) begin
          write_q <= we;
        end

        always_ff @(posedge clk) begin
          if (we) begin
            waddr_q <= waddr;
            wdata_q <= wdata;
          end
        end

        assign write_en   = write_q;
        assign write_addr = waddr_q;
        assign write_data = wdata_q;
      end else begin : g_write_direct
        assign write_en   = we;
        assign write_addr = waddr;
        assign write_data = wdata;
      end

      // Write
      always_ff @(posedge clk) begin
        if (write_en) begin
          mem[write_addr] <= write_data;
        end
      end

      // Read the old word on a collision, then delay to the macro latency
      always_ff @(posedge clk) begin
        read_valid_q <= {read_valid_q[0], read_q};
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          data_q[0] <= mem[raddr_q];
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
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // Read the old word on a collision
      always_ff @(posedge clk) begin
        if (re) begin
          rdata <= mem[raddr];
        end
      end
    end
  end

endmodule
