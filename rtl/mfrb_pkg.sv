// Shared types and constants

package mfrb_pkg;

  import mfrb_cfg_pkg::*;
  export mfrb_cfg_pkg::*;

  // Sizes of the search
  localparam int unsigned SEQ_W = 48;
  localparam int unsigned BEAM_W = (NUM_BEAMS > 1) ? $clog2(NUM_BEAMS) : 1;
  localparam int unsigned CHAN_W = $clog2(NUM_CHANNELS);
  localparam int unsigned DELAY_W = $clog2(NUM_DELAYS);
  localparam int unsigned IN_FIFO_LEVEL_W = $clog2(IN_FIFO_DEPTH) + 1;
  localparam int unsigned NUM_PASSES = 3;
  localparam int unsigned PASS_W = 2;
  localparam int unsigned BLOCK_LEN = 32;
  localparam int unsigned BLOCK_LEN_W = $clog2(BLOCK_LEN);
  localparam int unsigned HIST_DEPTH = 16384;
  localparam int unsigned DEC_DEPTH = 1024;
  localparam int unsigned GAP_MAX = 1024;
  localparam int unsigned GAP_W = $clog2(GAP_MAX) + 1;

  // Count of one beam's gaps in an overflow gap queue, with its head and hand-over
  localparam int unsigned GAP_QUEUE_W = $clog2(GAP_QUEUE_DEPTH + 3);
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;

  // Starts and resynchronizations of a beam are counted modulo 2^EPOCH_COUNT_W.
  // Only cut-out admission decides by this count, over the fixed 9 cycles from
  // the cluster port, in which no 64 restarts fit. Clustering places a block
  // in its epoch by counting the blocks issued instead.
  localparam int unsigned EPOCH_COUNT_W = 6;

  // Sequence numbers compare by their signed 48-bit difference
  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // Clear the top p bits of a pass-p position after every add. The position is
  // the sequence number shifted right by p, so it wraps at 2^(SEQ_W-p).
  function automatic logic [SEQ_W-1:0] pass_wrap(input logic [SEQ_W-1:0] value,
                                                 input logic [PASS_W-1:0] pass);
    case (pass)
      2'd0: return value;
      2'd1: return {1'b0, value[SEQ_W-2:0]};
      default: return {2'b00, value[SEQ_W-3:0]};
    endcase
  endfunction

  // Return a - b modulo 2^(SEQ_W-p), sign-extended to SEQ_W bits
  function automatic logic [SEQ_W-1:0] pass_diff(
      input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b, input logic [PASS_W-1:0] pass);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    case (pass)
      2'd0: ;
      2'd1: diff[SEQ_W-1] = diff[SEQ_W-2];
      default: diff[SEQ_W-1-:2] = {2{diff[SEQ_W-3]}};
    endcase
    return diff;
  endfunction

  // Test a strictly before b modulo 2^(SEQ_W-p)
  function automatic logic pass_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b,
                                       input logic [PASS_W-1:0] pass);
    logic [SEQ_W-1:0] diff;
    diff = pass_diff(a, b, pass);
    return diff[SEQ_W-1];
  endfunction

  // Block numbers are positions shifted right by BLOCK_LEN_W
  localparam int unsigned BLOCK_NUM_W = SEQ_W - BLOCK_LEN_W;

  function automatic logic [BLOCK_NUM_W-1:0] block_wrap(input logic [BLOCK_NUM_W-1:0] value,
                                                        input logic [PASS_W-1:0] pass);
    logic [SEQ_W-1:0] position;
    position = pass_wrap({value, BLOCK_LEN_W'(0)}, pass);
    return BLOCK_NUM_W'(position >> BLOCK_LEN_W);
  endfunction

  function automatic logic [BLOCK_NUM_W-1:0] block_diff(input logic [BLOCK_NUM_W-1:0] a,
                                                        input logic [BLOCK_NUM_W-1:0] b,
                                                        input logic [PASS_W-1:0] pass);
    logic [SEQ_W-1:0] diff;
    diff = pass_diff({a, BLOCK_LEN_W'(0)}, {b, BLOCK_LEN_W'(0)}, pass);
    return BLOCK_NUM_W'(diff >> BLOCK_LEN_W);
  endfunction

  function automatic logic block_before(input logic [BLOCK_NUM_W-1:0] a,
                                        input logic [BLOCK_NUM_W-1:0] b,
                                        input logic [PASS_W-1:0] pass);
    return pass_before({a, BLOCK_LEN_W'(0)}, {b, BLOCK_LEN_W'(0)}, pass);
  endfunction

  // Input stream
  localparam int unsigned IN_DATA_W = 128;
  localparam int unsigned IN_BYTES = IN_DATA_W / 8;
  localparam int unsigned IN_BEATS = NUM_CHANNELS / IN_BYTES;
  localparam logic [15:0] HDR_MAGIC = 16'hFB5C;
  localparam logic [7:0] HDR_VERSION = 8'h01;
  localparam int unsigned UFLAG_W = 16;
  localparam int unsigned UFLAG_BAD = 0;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] num_channels;
    logic [UFLAG_W-1:0] flags;
    logic [SEQ_W-1:0] seq;
    logic [7:0] beam;
    logic [7:0] version;
    logic [15:0] magic;
  } in_hdr_t;

  // Front-end channel lanes
  localparam int unsigned FE_LANES = 4;
  localparam int unsigned FE_BEATS = NUM_CHANNELS / FE_LANES;
  localparam int unsigned FE_BEAT_W = $clog2(FE_BEATS);

  // Memory port
  localparam int unsigned AXI_ADDR_W = 34;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned MEM_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned MEM_BEAT_SHIFT = $clog2(MEM_BEAT_BYTES);
  localparam int unsigned MEM_ADDR_W = AXI_ADDR_W - MEM_BEAT_SHIFT;
  localparam int unsigned MEM_MAX_BURST = 16;
  localparam int unsigned MEM_PAGE_BEATS = 4096 / MEM_BEAT_BYTES;
  localparam int unsigned MEM_MAX_READS = 64;
  localparam int unsigned SPEC_BEATS = (NUM_CHANNELS + MEM_BEAT_BYTES - 1) / MEM_BEAT_BYTES;

  // Memory manager clients
  localparam int unsigned MM_CLIENTS = 5;
  localparam int unsigned MM_CLIENT_W = 3;
  typedef enum logic [MM_CLIENT_W-1:0] {
    MM_RING_WRITER = 3'd0,
    MM_INPUT_READER = 3'd1,
    MM_FDMT = 3'd2,
    MM_TRIAL = 3'd3,
    MM_CUTOUT = 3'd4
  } mm_client_e;

  localparam int unsigned MM_REQ_LEN_W = 8;

  // Read request, len is beats minus one
  typedef struct packed {
    logic [MEM_ADDR_W-1:0]   addr;
    logic [MM_REQ_LEN_W-1:0] len;
  } mm_rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic err;
    logic last;
  } mm_rd_data_t;

  // Write beat, mark asks for a completion
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic mark;
  } mm_wr_beat_t;

  typedef struct packed {logic err;} mm_wr_done_t;

  // Memory manager weights and status
  localparam int unsigned MM_WEIGHT_W = 4;

  typedef struct packed {
    logic [6:0] reads_outstanding;
    logic [7:0] writes_outstanding;
    logic idle;
  } mm_status_t;

  // Front-end item kinds
  typedef enum logic [1:0] {
    FE_SPECTRUM = 2'd0,
    FE_GAP = 2'd1,
    FE_RESYNC = 2'd2
  } fe_kind_e;

  // Descriptor ahead of each front-end item
  typedef struct packed {
    fe_kind_e kind;
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] seq;
    logic [GAP_W-1:0] count;
    logic [UFLAG_W-1:0] flags;
  } fe_desc_t;

  // Input FIFO entry
  typedef struct packed {
    logic is_desc;
    logic last;
    logic [IN_DATA_W-1:0] data;
  } in_fifo_t;

  // Ingest to RFI
  typedef struct packed {
    logic is_desc;
    logic last;
    logic [IN_DATA_W-1:0] data;
  } ing_item_t;

  // RFI to normalization, one beat of four channels
  localparam int unsigned DEV_W = 20;
  localparam int unsigned STAT_W = 16;

  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
    logic [FE_LANES-1:0][DEV_W-1:0] dev;
    logic [FE_LANES-1:0][STAT_W-1:0] scale;
    logic [BANK_W-1:0] bank;
  } rfi_beat_t;

  // Normalized samples, four channels a beat
  typedef struct packed {
    logic is_desc;
    logic last;
    fe_desc_t desc;
    logic [FE_LANES-1:0][7:0] sample;
  } nrm_beat_t;

  // Decimated stream to the ring writer
  typedef struct packed {
    logic is_desc;
    logic last;
    logic [PASS_W-1:0] pass;
    fe_desc_t desc;
    logic [FE_LANES-1:0][7:0] sample;
  } dec_beat_t;

  // Ring state published per beam and pass; generation toggles at every start
  // and resynchronization, so a restart at an unchanged epoch is seen too
  typedef struct packed {
    logic generation;
    logic started;
    logic [SEQ_W-1:0] epoch;
    logic [SEQ_W-1:0] durable;
    logic [SEQ_W-1:0] valid_from;
  } ring_state_t;

  // Configuration set, one per bank
  localparam int unsigned NUM_INJ = 4;
  localparam int unsigned INJ_BEAM_W = 5;

  // The beam keeps all five register bits, so a program for a beam that this
  // build does not have matches no spectrum
  typedef struct packed {
    logic enable;
    logic [INJ_BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] start;
    logic [11:0] dm;
    logic [6:0] width;
    logic [7:0] amplitude;
  } inj_prog_t;

  typedef struct packed {
    logic [NUM_CHANNELS-1:0] rfi_mask;
    logic [7:0] rfi_clip_k;
    logic [3:0] rfi_mean_shift;
    logic [3:0] rfi_scale_shift;
    logic [STAT_W-1:0] rfi_scale_min;
    logic [STAT_W-1:0] rfi_scale_max;
    logic rfi_clip_en;
    logic rfi_automask_en;
    logic rfi_zdm_en;
    logic [11:0] norm_gain;
    logic [NUM_PASSES-1:0] pass_en;
    logic [15:0] trial_thresh;
    logic [15:0] trig_thresh;
    logic [15:0] clus_time_link;
    logic [11:0] clus_dm_link;
    logic [3:0] clus_width_link;
    logic [15:0] clus_max_window;
    logic [15:0] cand_rate;
    logic [15:0] trig_rate;
    logic [15:0] rate_window;
    logic [NUM_INJ-1:0][$bits(inj_prog_t)-1:0] inj;
  } cfg_set_t;

  // Commit broadcast and bank table
  // Rank orders the valid banks by effective sequence number, 0 oldest. A set
  // loaded by a reset has no effective sequence number (eff reads 0) and holds
  // rank 0 until it is freed.
  typedef struct packed {
    logic valid;
    logic reset_loaded;
    logic [BANK_W-1:0] rank;
    logic [SEQ_W-1:0] eff;
  } bank_info_t;

  typedef struct packed {
    logic valid;
    logic [BANK_W-1:0] bank;
    cfg_set_t set;
  } cfg_commit_t;

  // Output records
  localparam int unsigned OUT_DATA_W = 64;

  typedef enum logic [7:0] {
    REC_CANDIDATE = 8'h01,
    REC_TRIGGER = 8'h02,
    REC_RESYNC = 8'h03,
    REC_CUTOUT = 8'h04
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e kind;
    logic [7:0] beam;
    logic [SEQ_W-1:0] seq;
  } rec_head_t;

  typedef struct packed {
    logic [3:0] reserved3;
    logic [11:0] dm_max;
    logic [SEQ_W-1:0] last_seq;
    logic [3:0] reserved2;
    logic [11:0] dm_min;
    logic [SEQ_W-1:0] first_seq;
    logic [11:0] dm;
    logic [3:0] width;
    logic [15:0] snr;
    logic [15:0] members;
    logic [7:0] flags;
    logic [7:0] passes;
    rec_head_t head;
  } rec_candidate_t;

  typedef struct packed {
    logic [15:0] span_len;
    logic [SEQ_W-1:0] span_start;
    logic [11:0] dm;
    logic [3:0] width;
    logic [15:0] snr;
    logic [7:0] flags;
    logic [7:0] slot;
    logic [15:0] reserved;
    rec_head_t head;
  } rec_trigger_t;

  typedef struct packed {
    logic [7:0] reason;
    logic [7:0] reserved;
    logic [SEQ_W-1:0] prev_seq;
    rec_head_t head;
  } rec_resync_t;

  typedef struct packed {
    logic [15:0] span_len;
    logic [15:0] reserved;
    logic [31:0] bytes;
    logic [7:0] status;
    logic [7:0] slot;
    logic [SEQ_W-1:0] span_start;
    rec_head_t head;
  } rec_cutout_t;

  localparam logic [7:0] RESYNC_START = 8'd0;
  localparam logic [7:0] RESYNC_JUMP = 8'd1;

  // Ingest event strobes for counters and status
  typedef struct packed {
    logic hdr_err;
    logic beam_err;
    logic len_err;
    logic dup;
    logic jump;
    logic resync;
    logic [GAP_W-1:0] gap_samples;
    logic [GAP_W-1:0] lag_samples;
    logic beam_lost;
    logic resync_drop;
    logic flagged;
    logic in_stall;
    logic spectrum;
  } ing_event_t;

  // FDMT block of one beam and pass
  localparam int unsigned DM_W = 12;
  localparam int unsigned ROW_W = 12;
  localparam int unsigned FDMT_WORD_W = 16;

  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0] start;
    logic first;
    logic [EPOCH_COUNT_W-1:0] epoch_count;
    logic [BANK_W-1:0] bank;
  } fdmt_blk_t;

  // Input block beat from the reader, 64 channels of one sample
  typedef struct packed {
    fdmt_blk_t blk;
    logic [5:0] sample;
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } fdmt_in_beat_t;

  // One row of 32 samples between the engines and to the trial unit
  typedef struct packed {
    fdmt_blk_t blk;
    logic [ROW_W-1:0] row;
    logic last;
    logic [BLOCK_LEN-1:0][FDMT_WORD_W-1:0] sample;
  } fdmt_row_t;

  // Block settings the trial unit resolves for clustering and the queues
  typedef struct packed {
    logic [15:0] clus_time_link;
    logic [11:0] clus_dm_link;
    logic [3:0]  clus_width_link;
    logic [15:0] clus_max_window;
    logic [15:0] cand_rate;
    logic [15:0] trig_rate;
    logic [15:0] rate_window;
  } blk_cfg_t;

  // Detection of one row block, or the end marker of a block
  typedef struct packed {
    logic block_end;
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0] block_end_seq;
    logic first;
    logic [EPOCH_COUNT_W-1:0] epoch_count;
    blk_cfg_t cfg;
    logic [DM_W-1:0] dm;
    logic [3:0] width;
    logic [SEQ_W-1:0] time_seq;
    logic [15:0] snr;
    logic [15:0] trig_thresh;
  } det_t;

  // Rate settings and end sample of the block being clustered, sent with
  // every candidate and trigger
  typedef struct packed {
    logic [15:0] cand_rate;
    logic [15:0] trig_rate;
    logic [15:0] rate_window;
    logic [SEQ_W-1:0] block_end;
  } clu_blk_t;

  // Cut-out request of a trigger
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] peak_seq;
    logic [DM_W-1:0] dm;
    logic [3:0] width;
    logic [15:0] snr;
    logic [EPOCH_COUNT_W-1:0] epoch_count;
    logic old_epoch;
  } cut_req_t;

  // Back-end event strobes for counters and status
  typedef struct packed {
    logic candidate;
    logic trigger;
    logic cand_drop_rate;
    logic cand_drop_full;
    logic trig_drop_rate;
    logic trig_drop_full;
    logic cluster_evict;
    logic late_drop;
    logic cutout_done;
    logic cutout_refused;
    logic cutout_incomplete;
    logic cutout_timeout;
    logic block_done;
  } be_event_t;

  // Static registers seen by the units
  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;

  typedef struct packed {
    logic [PAGE_W-1:0] hist_base;
    logic [PAGE_W-1:0] p1_base;
    logic [PAGE_W-1:0] p2_base;
    logic [PAGE_W-1:0] fdmt_base;
    logic [PAGE_W-1:0] plane_base;
    logic [PAGE_W-1:0] cutout_base;
    logic [8:0] cutout_slots;
    logic [19:0] cutout_slot_size;
    logic [7:0] cutout_release;
  } mem_cfg_t;

endpackage
