// Candidate queue and cut-out DMA types

package mfrb_cq_pkg;

  import mfrb_pkg::*;

  // The queue and the DMA each use part of these constants
  // verilator lint_off UNUSEDPARAM

  // Queue depths
  localparam int unsigned CAND_DEPTH = 256;
  localparam int unsigned TRIG_DEPTH = 16;
  localparam int unsigned CUT_QUEUE_DEPTH = 256;

  // Cut-out span and admission
  localparam int unsigned CUT_MARGIN = 64;
  localparam int unsigned CUT_LAG = 2048;
  localparam int unsigned CUT_BYTES = 65536;
  localparam int unsigned CUT_LEN_W = 16;
  localparam int unsigned RATE_W = 16;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned SLOTS_W = 9;
  localparam int unsigned SLOT_SIZE_W = 20;
  localparam int unsigned BOX_INDEX_W = 4;
  localparam int unsigned BOX_LEN_W = 9;

  // Cycles without durable progress before a cut-out gives up the rest of its span
  localparam int unsigned CUT_WAIT_CYCLES = (NUM_CHANNELS >= 1024) ? (1 << 20) : (1 << 14);

  // Copy buffer, two whole read chunks and at least 32 beats
  localparam int unsigned CUT_CHUNK_BEATS = (SPEC_BEATS > MEM_MAX_BURST) ? SPEC_BEATS : MEM_MAX_BURST;
  localparam int unsigned CUT_BUF_BEATS = (2 * CUT_CHUNK_BEATS > 32) ? 2 * CUT_CHUNK_BEATS : 32;
  localparam int unsigned CUT_BUF_LEVEL_W = $clog2(CUT_BUF_BEATS + 1);

  // Trigger flags
  localparam int unsigned TRIG_FLAG_ADMITTED = 0;
  localparam int unsigned TRIG_FLAG_LATE = 1;
  localparam int unsigned TRIG_FLAG_NO_SLOT = 2;

  // Completion status
  localparam logic [7:0] CUT_COMPLETE = 8'd0;
  localparam logic [7:0] CUT_INCOMPLETE = 8'd1;
  localparam logic [7:0] CUT_TIMED_OUT = 8'd2;

  // verilator lint_on UNUSEDPARAM

  // Trigger offered to admission
  typedef struct packed {
    cut_req_t         req;
    logic [SEQ_W-1:0] block_end;
  } cq_adm_req_t;

  // Admitted cut-out waiting for its copy
  typedef struct packed {
    logic [BEAM_W-1:0]    beam;
    logic [SEQ_W-1:0]     first;
    logic [CUT_LEN_W-1:0] len;
    logic [PASS_W-1:0]    pass;
    logic [SLOT_W-1:0]    slot;
    logic [SEQ_W-1:0]     epoch;
    logic                 stale;
  } cut_entry_t;

  // Boxcar length of a width index, in samples of its pass
  function automatic logic [BOX_LEN_W-1:0] box_len(input logic [BOX_INDEX_W-1:0] index);
    case (index)
      4'd0:    return 9'd1;
      4'd1:    return 9'd2;
      4'd2:    return 9'd3;
      4'd3:    return 9'd4;
      4'd4:    return 9'd6;
      4'd5:    return 9'd8;
      4'd6:    return 9'd12;
      4'd7:    return 9'd16;
      4'd8:    return 9'd24;
      4'd9:    return 9'd32;
      4'd10:   return 9'd48;
      default: return 9'd64;
    endcase
  endfunction

endpackage
