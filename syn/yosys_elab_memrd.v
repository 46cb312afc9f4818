// Asynchronous read ports for the loop check

(* techmap_celltype = "$memrd_v2" *)
module mfrb_elab_memrd_hub #(
  parameter MEMID = "",
  parameter ABITS = 1,
  parameter WIDTH = 1,
  parameter CLK_ENABLE = 0,
  parameter CLK_POLARITY = 0,
  parameter TRANSPARENCY_MASK = 0,
  parameter COLLISION_X_MASK = 0,
  parameter CE_OVER_SRST = 0,
  parameter ARST_VALUE = 0,
  parameter SRST_VALUE = 0,
  parameter INIT_VALUE = 0
) (
  input CLK,
  input EN,
  input ARST,
  input SRST,
  input [ABITS-1:0] ADDR,
  output [WIDTH-1:0] DATA
);

  // Leave clocked ports as they are
  wire _TECHMAP_FAIL_ = CLK_ENABLE;

  // Route every address bit to every data bit through one node, which keeps
  // the paths of the port but needs ABITS + WIDTH edges instead of their product
  wire address_any = |ADDR;

  // Keep the control inputs loaded, without paths to the data
  wire control_any = |{CLK, EN, ARST, SRST};

  // Drive the data in slices, because the check pass also spends time in the
  // square of each port width
  localparam SLICE = 32;

  genvar slice_start;
  for (slice_start = 0; slice_start < WIDTH; slice_start = slice_start + SLICE) begin : g_data
    localparam SLICE_WIDTH = WIDTH - slice_start < SLICE ? WIDTH - slice_start : SLICE;

    \$not #(
      .A_SIGNED(0),
      .A_WIDTH (SLICE_WIDTH),
      .Y_WIDTH (SLICE_WIDTH)
    ) u_data (
      .A({SLICE_WIDTH{address_any}}),
      .Y(DATA[slice_start+:SLICE_WIDTH])
    );
  end

endmodule
