// Full configuration constants

package mfrb_cfg_pkg;

  localparam string CFG_NAME = "full";

  localparam int unsigned NUM_BEAMS = 32;
  localparam int unsigned NUM_CHANNELS = 1024;
  localparam int unsigned NUM_DELAYS = 2048;

  // Input FIFO sized from the worst stall of the specification
  localparam int unsigned IN_FIFO_DEPTH = 4096;

  // Overflow gap queue of each ring writer pass, sized from the fill backlog
  localparam int unsigned GAP_QUEUE_DEPTH = 1024;

endpackage
