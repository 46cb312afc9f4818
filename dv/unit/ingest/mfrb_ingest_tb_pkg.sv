// Ingest FIFO testbench definitions

package mfrb_ingest_tb_pkg;

  // Traffic modes
  localparam logic [1:0] MODE_RANDOM = 2'd0;
  localparam logic [1:0] MODE_STREAM = 2'd1;
  localparam logic [1:0] MODE_BURST = 2'd2;

endpackage
