// Two-port RAM wrapper, one read and one write port

module mfrb_ram_1r1w #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  re,
  input  logic [ADDR_WIDTH-1:0] raddr,
  output logic [     WIDTH-1:0] rdata,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] waddr,
  input  logic [     WIDTH-1:0] wdata
);

  // A read returns data one cycle after re. A read and a write to the same
  // address in the same cycle return the old data.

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

    logic [WIDE_ADDR_WIDTH-1:0]                   raddr_wide;
    logic [WIDE_ADDR_WIDTH-1:0]                   waddr_wide;
    logic [TILE_ADDR_WIDTH-1:0]                   tile_raddr;
    logic [TILE_ADDR_WIDTH-1:0]                   tile_waddr;
    logic [      ROW_WIDTH-1:0]                   read_row;
    logic [      ROW_WIDTH-1:0]                   write_row;
    logic [      ROW_WIDTH-1:0]                   read_row_q;
    logic [   PADDED_WIDTH-1:0]                   wdata_padded;
    logic [           ROWS-1:0][PADDED_WIDTH-1:0] row_rdata;
    logic [   PADDED_WIDTH-1:0]                   rdata_padded;

    // Split the addresses into row and tile address
    assign raddr_wide = WIDE_ADDR_WIDTH'(raddr);
    assign waddr_wide = WIDE_ADDR_WIDTH'(waddr);
    assign tile_raddr = raddr_wide[TILE_ADDR_WIDTH-1:0];
    assign tile_waddr = waddr_wide[TILE_ADDR_WIDTH-1:0];
    assign read_row = (ROWS > 1) ? raddr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign write_row = (ROWS > 1) ? waddr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign wdata_padded = PADDED_WIDTH'(wdata);

    // Remember the row of a read
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read  = re && (read_row == ROW_WIDTH'(row));
      assign row_write = we && (write_row == ROW_WIDTH'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          MACRO_128X64: begin : g_128x64
            fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          MACRO_64X64: begin : g_64x64
            fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          MACRO_32X46: begin : g_32x46
            fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end

    // Select the row that was read
    assign rdata_padded = row_rdata[read_row_q];
    assign rdata = rdata_padded[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_pad
      logic [PADDED_WIDTH-WIDTH-1:0] pad_unused;

      // Drop the padding bits of the last column
      assign pad_unused = rdata_padded[PADDED_WIDTH-1:WIDTH];
    end

  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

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

endmodule
