// Primitive testbench definitions

package mfrb_prim_tb_pkg;

  localparam logic [1:0] MODE_RANDOM = 2'd0;
  localparam logic [1:0] MODE_FILL = 2'd1;
  localparam logic [1:0] MODE_DRAIN = 2'd2;
  localparam logic [1:0] MODE_STREAM = 2'd3;

endpackage
