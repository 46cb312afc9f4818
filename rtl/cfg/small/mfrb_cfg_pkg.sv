// Small configuration constants

package mfrb_cfg_pkg;

  localparam string CFG_NAME = "small";

  localparam int unsigned NUM_BEAMS = 4;
  localparam int unsigned NUM_CHANNELS = 64;
  localparam int unsigned NUM_DELAYS = 128;

  // Input FIFO sized from the worst stall of the specification
  localparam int unsigned IN_FIFO_DEPTH = 512;

  // Keep the overflow gap queue small enough for a test to fill
  localparam int unsigned GAP_QUEUE_DEPTH = 32;

endpackage
