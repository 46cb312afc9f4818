// Full configuration with four beams

package mfrb_cfg_pkg;

  localparam string CFG_NAME = "full4";

  localparam int unsigned NUM_BEAMS = 4;
  localparam int unsigned NUM_CHANNELS = 1024;
  localparam int unsigned NUM_DELAYS = 2048;

  // Scale the input FIFO with the beam count, because the input rate per period does
  localparam int unsigned IN_FIFO_DEPTH = 512;

  // Scale the overflow gap queue with the beam count for the same reason
  localparam int unsigned GAP_QUEUE_DEPTH = 128;

endpackage
