// Single-port RAM wrapper

module mfrb_ram_sp #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  en,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] addr,
  input  logic [     WIDTH-1:0] wdata,
  output logic [     WIDTH-1:0] rdata
);

  // A read returns data one cycle after en with we low. A write cycle leaves
  // rdata undefined.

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

    logic [WIDE_ADDR_WIDTH-1:0]                   addr_wide;
    logic [TILE_ADDR_WIDTH-1:0]                   tile_addr;
    logic [      ROW_WIDTH-1:0]                   row_select;
    logic [      ROW_WIDTH-1:0]                   read_row_q;
    logic [   PADDED_WIDTH-1:0]                   wdata_padded;
    logic [           ROWS-1:0][PADDED_WIDTH-1:0] row_rdata;
    logic [   PADDED_WIDTH-1:0]                   rdata_padded;

    // Split the address into row and tile address
    assign addr_wide = WIDE_ADDR_WIDTH'(addr);
    assign tile_addr = addr_wide[TILE_ADDR_WIDTH-1:0];
    assign row_select = (ROWS > 1) ? addr_wide[WIDE_ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;
    assign wdata_padded = PADDED_WIDTH'(wdata);

    // Remember the row of a read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_select;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row_select == ROW_WIDTH'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          MACRO_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X128: begin : g_256x128
            fakeram_256x128 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X64: begin : g_256x64
            fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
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

endmodule
