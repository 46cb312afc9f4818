// Cluster unit types

package mfrb_cluster_pkg;

  import mfrb_pkg::*;

  localparam int unsigned CLUSTER_ENTRIES = 16;
  localparam int unsigned CLUSTER_GROUP = 4;
  localparam int unsigned CLUSTER_GROUPS = CLUSTER_ENTRIES / CLUSTER_GROUP;
  localparam int unsigned XCODE_W = 4;
  localparam int unsigned MEMBERS_W = 16;
  localparam int unsigned WIDTH_W = 4;
  localparam int unsigned SNR_W = 16;
  localparam int unsigned DM_LINK_W = DM_W + 1;
  localparam int unsigned DM_LOW_W = DM_W + 2;
  localparam int unsigned X_LINK_W = XCODE_W + 1;
  localparam int unsigned X_LOW_W = XCODE_W + 2;
  localparam int unsigned WM_OFF_W = 9;

  // Blocks of one beam between issue and the start of their clustering: one a
  // pass until the off-chip engine reports it done, the four contexts of the
  // trial unit, the eight entries of its record FIFO, and the two entries of
  // this unit's input FIFO and its first stage
  localparam int unsigned BEAM_BLOCKS_MAX = NUM_PASSES + 4 + 8 + 3;
  localparam int unsigned BEAM_BLOCKS_W = $clog2(BEAM_BLOCKS_MAX + 1);

  // Entry of a cluster table, valid kept apart
  typedef struct packed {
    logic closed;
    logic window;
    logic triggered;
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] last;
    logic [SEQ_W-1:0] peak_time;
    logic [DM_W-1:0] peak_dm;
    logic [WIDTH_W-1:0] peak_width;
    logic [SNR_W-1:0] peak_snr;
    logic peak_trig;
    logic [DM_W-1:0] dm_min;
    logic [DM_W-1:0] dm_max;
    logic [XCODE_W-1:0] x_min;
    logic [XCODE_W-1:0] x_max;
    logic [MEMBERS_W-1:0] members;
    logic [NUM_PASSES-1:0] passes;
  } clu_entry_t;

  // RAM word of one entry with its row of the peak time order
  typedef struct packed {
    clu_entry_t entry;
    logic [CLUSTER_ENTRIES-1:0] earlier;
  } clu_word_t;

  // Time relations of a detection to one entry
  typedef struct packed {
    logic t_low;
    logic t_high;
    logic lt_first;
    logic gt_last;
    logic lt_peak;
    logic eq_peak;
  } clu_rel_t;

  // Time fields that the table write of this cycle changes
  typedef struct packed {
    logic [CLUSTER_ENTRIES-1:0] place;
    logic [CLUSTER_ENTRIES-1:0] start;
    logic [CLUSTER_ENTRIES-1:0] peak;
    logic [CLUSTER_ENTRIES-1:0] fold_target;
    logic [CLUSTER_ENTRIES-1:0] fold_source;
    logic fold_first;
    logic fold_last;
    logic fold_peak;
  } clu_fwd_t;

  // Detection with its precomputed link bounds
  typedef struct packed {
    det_t det;
    logic block_start;
    logic trig;
    logic [XCODE_W-1:0] x;
    logic [SEQ_W-1:0] t_plus;
    logic [SEQ_W-1:0] t_minus;
    logic [DM_LINK_W-1:0] dm_plus;
    logic signed [DM_LOW_W-1:0] dm_minus;
    logic [X_LINK_W-1:0] x_plus;
    logic signed [X_LOW_W-1:0] x_minus;
    logic signed [WM_OFF_W-1:0] wm_off;
  } clu_item_t;

  // Operations on the working table
  typedef enum logic [3:0] {
    OP_NONE,
    OP_LOAD,
    OP_FOLD,
    OP_CLOSE,
    OP_TRIGGERED,
    OP_FREE,
    OP_CLEAR
  } clu_op_e;

  // Sequencer steps that write the working table, one flag each
  typedef struct packed {
    logic start_load;
    logic flush_close;
    logic end_close;
    logic trigger;
    logic evict_trigger;
    logic release_closed;
    logic evict_leave;
    logic merge_apply;
  } clu_step_t;

  // Width code of width index w in pass p
  function automatic logic [XCODE_W-1:0] width_code(logic [PASS_W-1:0] pass,
                                                    logic [WIDTH_W-1:0] width);
    case (pass)
      2'd1: return (width == '0) ? XCODE_W'(1) : width + XCODE_W'(2);
      2'd2: begin
        if (width == '0) begin
          return XCODE_W'(3);
        end
        if (width == WIDTH_W'(1)) begin
          return XCODE_W'(5);
        end
        return width + XCODE_W'(4);
      end
      default: return width;
    endcase
  endfunction

  // Watermark of a block key as an offset from its end sample
  function automatic logic signed [WM_OFF_W-1:0] wm_offset(logic [WM_OFF_W-1:0] end_low,
                                                           logic [PASS_W-1:0] block_pass);
    logic signed [WM_OFF_W-1:0] best;
    logic signed [WM_OFF_W-1:0] offset;
    logic [WM_OFF_W-1:0] round_up;
    logic [WM_OFF_W-1:0] size;
    logic carry;
    best = '0;
    for (int unsigned pass = 0; pass < NUM_PASSES; pass++) begin
      carry = (PASS_W'(pass) <= block_pass);
      size = WM_OFF_W'(BLOCK_LEN << pass);
      round_up = (~end_low - WM_OFF_W'(carry)) & (size - 1'b1);
      offset = $signed(WM_OFF_W'(1) + WM_OFF_W'(carry) + round_up - size);
      if (pass == 0 || offset < best) begin
        best = offset;
      end
    end
    return best;
  endfunction

endpackage
