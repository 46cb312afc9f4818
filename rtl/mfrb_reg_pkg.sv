// Register map

package mfrb_reg_pkg;

  localparam int unsigned REG_ADDR_W = 16;

  // Global registers
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h000;
  localparam logic [REG_ADDR_W-1:0] REG_HWCFG = 16'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL = 16'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 16'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT = 16'h010;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [REG_ADDR_W-1:0] REG_LAG_LIMIT = 16'h018;
  localparam logic [REG_ADDR_W-1:0] REG_IN_FIFO_HWM = 16'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_IN_FIFO_LEVEL = 16'h020;
  localparam logic [REG_ADDR_W-1:0] REG_RFI_SEED = 16'h024;
  localparam logic [REG_ADDR_W-1:0] REG_MM_WEIGHT = 16'h028;
  localparam logic [REG_ADDR_W-1:0] REG_MM_STATUS = 16'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_BEAM_SEL = 16'h030;
  localparam logic [REG_ADDR_W-1:0] REG_BEAM_EXP_LO = 16'h034;
  localparam logic [REG_ADDR_W-1:0] REG_BEAM_EXP_HI = 16'h038;

  // Memory registers
  localparam logic [REG_ADDR_W-1:0] REG_HIST_BASE = 16'h040;
  localparam logic [REG_ADDR_W-1:0] REG_P1_BASE = 16'h044;
  localparam logic [REG_ADDR_W-1:0] REG_P2_BASE = 16'h048;
  localparam logic [REG_ADDR_W-1:0] REG_FDMT_BASE = 16'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_PLANE_BASE = 16'h050;
  localparam logic [REG_ADDR_W-1:0] REG_CUTOUT_BASE = 16'h054;
  localparam logic [REG_ADDR_W-1:0] REG_CUTOUT_SLOTS = 16'h058;
  localparam logic [REG_ADDR_W-1:0] REG_CUTOUT_SLOT_SIZE = 16'h05C;
  localparam logic [REG_ADDR_W-1:0] REG_CUTOUT_RELEASE = 16'h060;
  localparam logic [REG_ADDR_W-1:0] REG_CUTOUT_FILL = 16'h064;

  // Commit registers
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT_SEQ_LO = 16'h080;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT_SEQ_HI = 16'h084;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT = 16'h088;
  localparam logic [REG_ADDR_W-1:0] REG_COMMIT_STATUS = 16'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_BANK_EFF_BASE = 16'h090;

  // Counters
  localparam logic [REG_ADDR_W-1:0] REG_CNT_BASE = 16'h100;
  localparam int unsigned NUM_COUNTERS = 29;

  typedef enum int unsigned {
    CNT_HDR_ERR,
    CNT_BEAM_ERR,
    CNT_LEN_ERR,
    CNT_DUP,
    CNT_JUMP,
    CNT_RESYNC,
    CNT_GAP_SAMPLES,
    CNT_LAG_SAMPLES,
    CNT_FLAGGED,
    CNT_BEAM_LOST,
    CNT_RING_OVERRUN,
    CNT_COMMIT_REFUSED,
    CNT_MEM_ERR,
    CNT_RESYNC_DROP,
    CNT_IN_STALL,
    CNT_SPECTRA,
    CNT_CANDIDATES,
    CNT_TRIGGERS,
    CNT_CAND_DROP_RATE,
    CNT_CAND_DROP_FULL,
    CNT_TRIG_DROP_RATE,
    CNT_TRIG_DROP_FULL,
    CNT_CLUSTER_EVICT,
    CNT_LATE_DROP,
    CNT_CUTOUT_DONE,
    CNT_CUTOUT_REFUSED,
    CNT_CUTOUT_INCOMPLETE,
    CNT_BLOCKS,
    CNT_CUTOUT_TIMEOUT
  } counter_e;

  // Shadow set
  localparam logic [REG_ADDR_W-1:0] REG_SH_RFI_CLIP = 16'h200;
  localparam logic [REG_ADDR_W-1:0] REG_SH_RFI_SCALE = 16'h204;
  localparam logic [REG_ADDR_W-1:0] REG_SH_NORM_GAIN = 16'h208;
  localparam logic [REG_ADDR_W-1:0] REG_SH_PASS_EN = 16'h20C;
  localparam logic [REG_ADDR_W-1:0] REG_SH_TRIAL_THRESH = 16'h210;
  localparam logic [REG_ADDR_W-1:0] REG_SH_TRIG_THRESH = 16'h214;
  localparam logic [REG_ADDR_W-1:0] REG_SH_CLUS_LINK = 16'h218;
  localparam logic [REG_ADDR_W-1:0] REG_SH_CLUS_WINDOW = 16'h21C;
  localparam logic [REG_ADDR_W-1:0] REG_SH_RATE = 16'h220;
  localparam logic [REG_ADDR_W-1:0] REG_SH_RATE_WINDOW = 16'h224;
  localparam logic [REG_ADDR_W-1:0] REG_SH_INJ_BASE = 16'h240;
  localparam logic [REG_ADDR_W-1:0] REG_SH_MASK_BASE = 16'h400;

  // Event bits
  localparam int unsigned EVT_HDR_ERR = 0;
  localparam int unsigned EVT_BEAM_ERR = 1;
  localparam int unsigned EVT_LEN_ERR = 2;
  localparam int unsigned EVT_DUP = 3;
  localparam int unsigned EVT_JUMP = 4;
  localparam int unsigned EVT_RESYNC = 5;
  localparam int unsigned EVT_GAP = 6;
  localparam int unsigned EVT_LAG_FILL = 7;
  localparam int unsigned EVT_BEAM_LOST = 8;
  localparam int unsigned EVT_RING_OVERRUN = 9;
  localparam int unsigned EVT_COMMIT_REFUSED = 10;
  localparam int unsigned EVT_MEM_ERR = 11;
  localparam int unsigned EVT_RESYNC_DROP = 12;
  localparam int unsigned EVT_SEARCH_RESET_DONE = 13;
  localparam int unsigned EVT_FLAGGED = 14;
  localparam int unsigned EVT_CANDIDATE = 16;
  localparam int unsigned EVT_TRIGGER = 17;
  localparam int unsigned EVT_CAND_DROP = 18;
  localparam int unsigned EVT_TRIG_DROP = 19;
  localparam int unsigned EVT_CLUSTER_EVICT = 20;
  localparam int unsigned EVT_LATE_DROP = 21;
  localparam int unsigned EVT_CUTOUT_DONE = 22;
  localparam int unsigned EVT_CUTOUT_REFUSED = 23;
  localparam int unsigned EVT_CUTOUT_INCOMPLETE = 24;
  localparam int unsigned EVT_CUTOUT_TIMEOUT = 25;
  localparam logic [31:0] EVT_IMPLEMENTED = 32'h03FF_7FFF;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h4D46_5242;
  localparam logic [31:0] MAP_VERSION = 32'h0100_0000;
  localparam logic [10:0] LAG_LIMIT_RESET = 11'd256;
  localparam logic [31:0] RFI_SEED_RESET = 32'h0A00_8000;
  localparam logic [15:0] MM_WEIGHT_RESET = 16'h1482;
  localparam logic [21:0] HIST_BASE_RESET = 22'h00000;
  localparam logic [21:0] P1_BASE_RESET = 22'h20000;
  localparam logic [21:0] P2_BASE_RESET = 22'h22000;
  localparam logic [21:0] FDMT_BASE_RESET = 22'h24000;
  localparam logic [21:0] PLANE_BASE_RESET = 22'h30000;
  localparam logic [21:0] CUTOUT_BASE_RESET = 22'h31000;
  localparam logic [8:0] CUTOUT_SLOTS_RESET = 9'd16;
  localparam logic [19:0] CUTOUT_SLOT_SIZE_RESET = 20'h900;
  localparam logic [31:0] SH_RFI_CLIP_RESET = 32'h0007_6A50;
  localparam logic [31:0] SH_RFI_SCALE_RESET = 32'h4000_0010;
  localparam logic [11:0] SH_NORM_GAIN_RESET = 12'h300;
  localparam logic [2:0] SH_PASS_EN_RESET = 3'h7;
  localparam logic [15:0] SH_TRIAL_THRESH_RESET = 16'h0800;
  localparam logic [15:0] SH_TRIG_THRESH_RESET = 16'h0C00;
  localparam logic [31:0] SH_CLUS_LINK_RESET = 32'h3010_0040;
  localparam logic [15:0] SH_CLUS_WINDOW_RESET = 16'h0800;
  localparam logic [31:0] SH_RATE_RESET = 32'h0008_0040;
  localparam logic [15:0] SH_RATE_WINDOW_RESET = 16'h0400;

endpackage
