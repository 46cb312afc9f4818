// Ring write arbitration and completion order

module mfrb_ring_issue
  import mfrb_pkg::*;
#(
  parameter  int unsigned SPEC_BEAT_W = (SPEC_BEATS > 1) ? $clog2(SPEC_BEATS) : 1,
  localparam int unsigned ENTRY_W     = PASS_W + BEAM_W
) (
  input  logic                                                      clk,
  input  logic                                                      rst_n,
  input  logic                                                      ctrl_all_clear,
  input  logic                                                      ctrl_all_halt,
  input  logic        [     PAGE_W-1:0]                             ctrl_rw_hist_base,
  input  logic        [     PAGE_W-1:0]                             ctrl_rw_p1_base,
  input  logic        [     PAGE_W-1:0]                             ctrl_rw_p2_base,
  input  logic        [ NUM_PASSES-1:0]                             pack_iss_sample,
  input  logic        [ NUM_PASSES-1:0]                             pack_iss_valid,
  input  logic        [ NUM_PASSES-1:0][ AXI_DATA_W-1:0]            pack_iss_data,
  input  logic        [ NUM_PASSES-1:0][     BEAM_W-1:0]            pack_iss_beam,
  input  logic        [ NUM_PASSES-1:0][      SEQ_W-1:0]            pack_iss_seq,
  input  logic        [ NUM_PASSES-1:0][SPEC_BEAT_W-1:0]            pack_iss_index,
  input  logic        [ NUM_PASSES-1:0]                             pack_iss_last,
  output logic        [ NUM_PASSES-1:0]                             iss_pack_pop,
  input  logic                                                      fill_iss_valid,
  input  logic        [    ENTRY_W-1:0]                             fill_iss_entry,
  input  logic        [      SEQ_W-1:0]                             fill_iss_seq,
  output logic                                                      iss_fill_take,
  input  logic        [ NUM_PASSES-1:0][  NUM_BEAMS-1:0][SEQ_W-1:0] trk_iss_valid_from,
  output logic                                                      rw_mm_wr_valid,
  output mm_wr_beat_t                                               rw_mm_wr_beat,
  input  logic                                                      mm_rw_wr_ready,
  input  logic                                                      mm_rw_wr_done,
  output logic                                                      iss_trk_raise,
  output logic        [     PASS_W-1:0]                             iss_trk_pass,
  output logic        [     BEAM_W-1:0]                             iss_trk_beam,
  output logic        [      SEQ_W-1:0]                             iss_trk_cand,
  output logic                                                      cmp_trk_done,
  output logic        [     PASS_W-1:0]                             cmp_trk_pass,
  output logic        [     BEAM_W-1:0]                             cmp_trk_beam,
  output logic                                                      cmp_trk_live,
  output logic        [      SEQ_W-1:0]                             cmp_trk_next,
  output logic        [     PASS_W-1:0]                             iss_out_pass,
  output logic        [     BEAM_W-1:0]                             iss_out_beam,
  output logic        [      SEQ_W-1:0]                             iss_out_seq,
  output logic        [SPEC_BEAT_W-1:0]                             iss_out_index,
  output logic                                                      iss_out_live,
  output logic                                                      iss_wr_busy,
  output logic                                                      iss_wr_pending,
  output logic                                                      iss_wr_drop
);

  localparam int unsigned HIST_DEPTH_W = $clog2(HIST_DEPTH);
  localparam int unsigned DEC_DEPTH_W = $clog2(DEC_DEPTH);
  localparam int unsigned PAGE_SHIFT = 12 - MEM_BEAT_SHIFT;
  localparam int unsigned SPEC_SHIFT = $clog2(SPEC_BEATS);
  localparam bit ONE_BEAT = SPEC_BEATS == 1;
  localparam int unsigned LOW_W = SEQ_W - NUM_PASSES;
  localparam int unsigned TREE_W = 1 << $clog2(LOW_W);
  // Keep 128 completion records, so that the record RAM is larger than 4,096
  // bits and goes onto a register-file macro. At 64 records it stayed in
  // about 3,400 flops with a 64-way read mux, 40 % of the unit's cells.
  localparam int unsigned COMP_DEPTH = 128;
  localparam int unsigned COMP_LEVEL_W = $clog2(COMP_DEPTH + 1);
  localparam int unsigned PEND_W = COMP_LEVEL_W + 1;
  localparam int unsigned HELD_DEPTH = 2;
  localparam int unsigned HELD_LEVEL_W = $clog2(HELD_DEPTH + 1);
  localparam logic [SPEC_BEAT_W-1:0] SPEC_LAST = SPEC_BEAT_W'(SPEC_BEATS - 1);

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_LIVE,
    SRC_FILL
  } src_e;

  // Beat of one pass taken from its packer
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0] seq;
    logic [SPEC_BEAT_W-1:0] index;
    logic last;
  } live_beat_t;

  // Fill sample taken from the fill engine
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
  } fill_sample_t;

  // Completion order record of one marked beat
  typedef struct packed {
    logic [PASS_W-1:0] pass;
    logic [BEAM_W-1:0] beam;
    logic live;
    logic [SEQ_W-1:0] seq;
  } comp_t;

  // Candidate valid_from of a sample. The slot of sample w held sample
  // w - depth, so valid_from must reach w + 1 - depth.
  function automatic logic [SEQ_W-1:0] cand_of(input logic [SEQ_W-1:0] seq,
                                               input logic [PASS_W-1:0] pass);
    if (pass == PASS_W'(0)) begin
      return seq + SEQ_W'(1) - SEQ_W'(HIST_DEPTH);
    end
    return pass_wrap(seq + SEQ_W'(1) - SEQ_W'(DEC_DEPTH), pass);
  endfunction

  // Order the bits below every pass's sign bit in a tree, so that no borrow
  // ripples through them. Returns {a < b, a == b}.
  function automatic logic [1:0] low_order(input logic [LOW_W-1:0] a, input logic [LOW_W-1:0] b);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] same;
    less = '0;
    same = '1;
    less[LOW_W-1:0] = ~a & b;
    same[LOW_W-1:0] = ~(a ^ b);
    for (int span = 1; span < TREE_W; span = 2 * span) begin
      for (int index = 0; index < TREE_W; index += 2 * span) begin
        less[index] = less[index+span] || (same[index+span] && less[index]);
        same[index] = same[index+span] && same[index];
      end
    end
    return {less[0], same[0]};
  endfunction

  // Test a strictly after b modulo 2^(SEQ_W-p). The difference has the sign
  // of the top bits of a and b and of the borrow from the bits below them.
  function automatic logic ahead_of(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b,
                                    input logic [PASS_W-1:0] pass);
    int   top;
    logic less;
    logic same;
    logic sign;
    top = SEQ_W - 1 - int'(pass);
    {less, same} = low_order(a[LOW_W-1:0], b[LOW_W-1:0]);
    for (int index = LOW_W; index < SEQ_W - 1; index++) begin
      if (index < top) begin
        less = (!a[index] && b[index]) || ((a[index] == b[index]) && less);
        same = same && (a[index] == b[index]);
      end
    end
    sign = a[top] ^ b[top] ^ less;
    same = same && (a[top] == b[top]);
    return !same && !sign;
  endfunction

  src_e                            src_q;
  logic         [      PASS_W-1:0] src_pass_q;
  logic         [      BEAM_W-1:0] fill_beam_q;
  logic         [       SEQ_W-1:0] fill_seq_q;
  logic         [ SPEC_BEAT_W-1:0] fill_index_q;

  live_beat_t   [  NUM_PASSES-1:0] live_in;
  live_beat_t   [  NUM_PASSES-1:0] live_head;
  logic         [  NUM_PASSES-1:0] live_push;
  logic         [  NUM_PASSES-1:0] live_valid;
  logic         [  NUM_PASSES-1:0] live_pop;
  logic         [  NUM_PASSES-1:0] live_release;
  logic         [  NUM_PASSES-1:0] live_empty;
  logic         [  NUM_PASSES-1:0] live_whole;
  logic         [  NUM_PASSES-1:0] live_unused;
  fill_sample_t                    fill_in;
  fill_sample_t                    fill_head;
  logic                            fill_push;
  logic                            fill_valid;
  logic                            fill_release;
  logic         [HELD_LEVEL_W-1:0] fill_level;
  logic                            fill_full;
  logic                            fill_empty;
  logic                            held_unused;
  logic                            sending;
  logic                            drop_q;

  logic         [       SEQ_W-1:0] live_cand       [NUM_PASSES];
  logic         [  NUM_PASSES-1:0] live_raise;
  logic         [       SEQ_W-1:0] fill_cand;
  logic         [       SEQ_W-1:0] fill_floor;
  logic                            fill_same;
  logic                            fill_over_floor;
  logic                            fill_over_prev;
  logic                            fill_raise;

  logic                            live_any;
  logic         [      PASS_W-1:0] live_pass;
  logic         [  NUM_PASSES-1:0] live_start;
  logic                            a_start;
  logic                            start_live;
  logic                            start_fill;
  logic                            cont_live;
  logic                            cont_fill;
  logic                            a_load;
  logic                            a_free;
  logic                            b_load;
  logic         [      PASS_W-1:0] fill_pass;
  logic         [      BEAM_W-1:0] fill_beam;

  logic                            a_valid_q;
  logic         [      PASS_W-1:0] a_pass_q;
  logic         [      BEAM_W-1:0] a_beam_q;
  logic         [       SEQ_W-1:0] a_seq_q;
  logic         [       SEQ_W-1:0] a_cand_q;
  logic         [ SPEC_BEAT_W-1:0] a_index_q;
  logic                            a_raise_q;
  logic                            raise_armed;
  logic                            b_busy_q;
  logic                            a_first_q;
  logic                            a_last_q;
  logic                            a_live_q;
  logic         [  AXI_DATA_W-1:0] a_data_q;

  logic         [      PASS_W-1:0] next_pass;
  logic         [      BEAM_W-1:0] next_beam;
  logic         [       SEQ_W-1:0] next_seq;
  logic         [ SPEC_BEAT_W-1:0] next_index;
  logic                            next_last;
  logic                            next_live;
  logic         [  AXI_DATA_W-1:0] next_data;
  logic         [       SEQ_W-1:0] next_cand;
  logic                            next_raise;

  logic         [      PAGE_W-1:0] base_q          [NUM_PASSES];

  logic         [  MEM_ADDR_W-1:0] a_base;
  logic         [  MEM_ADDR_W-1:0] a_offset;

  logic                            b_valid_q;
  mm_wr_beat_t                     b_beat_q;
  logic         [      PASS_W-1:0] b_pass_q;
  logic         [      BEAM_W-1:0] b_beam_q;
  logic         [       SEQ_W-1:0] b_seq_q;
  logic         [ SPEC_BEAT_W-1:0] b_index_q;
  logic                            b_live_q;

  comp_t                           comp_in;
  comp_t                           comp_out;
  logic                            comp_push;
  logic                            comp_in_ready;
  logic                            comp_out_valid;
  logic                            comp_pop;
  logic         [COMP_LEVEL_W-1:0] comp_level;
  logic                            comp_full;
  logic                            comp_empty;
  logic         [      PEND_W-1:0] pend_q;

  logic                            cmp_valid_q;
  comp_t                           cmp_q;
  logic         [       SEQ_W-1:0] cmp_next_q;
  logic                            comp_unused;

  // Hold two beats of every pass and two fill samples. The takes are the
  // buffers' registered readies, so the valids of the packers and the fill
  // engine only enter flops here, and the second entry keeps a beat a cycle
  // flowing.
  for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_live
    logic [HELD_LEVEL_W-1:0] level;
    logic                    full;
    logic                    last_in;
    logic                    last_out;
    logic [HELD_LEVEL_W-1:0] lasts_q;
    logic [       SEQ_W-1:0] floor;
    logic                    same;
    logic                    over_floor;
    logic                    over_prev;

    assign live_in[pass].data = pack_iss_data[pass];
    assign live_in[pass].beam = pack_iss_beam[pass];
    assign live_in[pass].seq = pack_iss_seq[pass];
    assign live_in[pass].index = pack_iss_index[pass];
    assign live_in[pass].last = pack_iss_last[pass];
    assign live_push[pass] = pack_iss_valid[pass] && !drop_q;
    assign live_release[pass] = live_pop[pass] || drop_q;

    mfrb_fifo #(
      .WIDTH($bits(live_beat_t)),
      .DEPTH(HELD_DEPTH)
    ) u_live (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_push[pass]),
      .in_ready (iss_pack_pop[pass]),
      .in_data  (live_in[pass]),
      .out_valid(live_valid[pass]),
      .out_ready(live_release[pass]),
      .out_data (live_head[pass]),
      .level    (level),
      .full     (full),
      .empty    (live_empty[pass])
    );

    // Count the held beats that end a sample
    assign last_in  = live_push[pass] && iss_pack_pop[pass] && pack_iss_last[pass];
    assign last_out = live_valid[pass] && live_release[pass] && live_head[pass].last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lasts_q <= '0;
      end else if (ctrl_all_clear) begin
        lasts_q <= '0;
      end else if (last_in != last_out) begin
        lasts_q <= last_in ? lasts_q + 1'b1 : lasts_q - 1'b1;
      end
    end

    // The head sample is whole once its last beat is held here, or else
    // once the packer counts a whole sample, which is then the head sample
    assign live_whole[pass] = (lasts_q != '0) || pack_iss_sample[pass];
    assign live_unused[pass] = (|level) || full;

    // Decide the raise of the head sample before it starts
    assign live_cand[pass] = cand_of(live_head[pass].seq, PASS_W'(pass));
    assign floor = trk_iss_valid_from[pass][live_head[pass].beam];
    assign same = (a_pass_q == PASS_W'(pass)) && (a_beam_q == live_head[pass].beam);
    assign over_floor = ahead_of(live_cand[pass], floor, PASS_W'(pass));
    assign over_prev = ahead_of(live_cand[pass], a_cand_q, PASS_W'(pass));
    assign live_raise[pass] = (ONE_BEAT && iss_trk_raise && same) ? over_prev : over_floor;
  end

  assign fill_in.entry = fill_iss_entry;
  assign fill_in.seq = fill_iss_seq;
  assign fill_push = fill_iss_valid && !drop_q;
  assign fill_release = start_fill || drop_q;

  mfrb_fifo #(
    .WIDTH($bits(fill_sample_t)),
    .DEPTH(HELD_DEPTH)
  ) u_fill (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fill_push),
    .in_ready (iss_fill_take),
    .in_data  (fill_in),
    .out_valid(fill_valid),
    .out_ready(fill_release),
    .out_data (fill_head),
    .level    (fill_level),
    .full     (fill_full),
    .empty    (fill_empty)
  );

  // Decide the raise of the fill sample before it starts
  assign fill_cand = cand_of(fill_head.seq, fill_pass);
  assign fill_floor = trk_iss_valid_from[fill_pass][fill_beam];
  assign fill_same = (a_pass_q == fill_pass) && (a_beam_q == fill_beam);
  assign fill_over_floor = ahead_of(fill_cand, fill_floor, fill_pass);
  assign fill_over_prev = ahead_of(fill_cand, a_cand_q, fill_pass);
  assign fill_raise = (ONE_BEAT && iss_trk_raise && fill_same) ? fill_over_prev : fill_over_floor;

  // Lowest pass with a whole sample held
  always_comb begin
    live_any  = 1'b0;
    live_pass = '0;
    for (int pass = NUM_PASSES - 1; pass >= 0; pass--) begin
      if (live_valid[pass] && live_whole[pass]) begin
        live_any  = 1'b1;
        live_pass = PASS_W'(pass);
      end
    end
  end

  // Start whole samples only, so every sample leaves as one run of beats.
  // Live samples take precedence at every sample boundary.
  assign a_free = !a_valid_q || b_load;
  assign start_live = (src_q == SRC_NONE) && a_free && !ctrl_all_halt && live_any;
  assign start_fill = (src_q == SRC_NONE) && a_free && !ctrl_all_halt && !live_any && fill_valid;
  assign cont_live = (src_q == SRC_LIVE) && a_free && live_valid[src_pass_q];
  assign cont_fill = (src_q == SRC_FILL) && a_free;
  assign a_load = start_live || start_fill || cont_live || cont_fill;
  assign a_start = start_live || start_fill;

  always_comb begin
    live_start = '0;
    live_pop   = '0;
    if (start_live) begin
      live_start[live_pass] = 1'b1;
      live_pop[live_pass]   = 1'b1;
    end else if (cont_live) begin
      live_pop[src_pass_q] = 1'b1;
    end
  end

  // Split the entry of the fill sample
  assign fill_pass = fill_head.entry[ENTRY_W-1:BEAM_W];
  assign fill_beam = fill_head.entry[BEAM_W-1:0];

  // Select the beat entering stage A
  always_comb begin
    next_pass  = '0;
    next_beam  = '0;
    next_seq   = '0;
    next_index = '0;
    next_last  = 1'b0;
    next_live  = 1'b0;
    if (start_live || cont_live) begin
      next_pass  = start_live ? live_pass : src_pass_q;
      next_beam  = live_head[next_pass].beam;
      next_seq   = live_head[next_pass].seq;
      next_index = live_head[next_pass].index;
      next_last  = live_head[next_pass].last;
      next_live  = 1'b1;
    end else if (start_fill) begin
      next_pass = fill_pass;
      next_beam = fill_beam;
      next_seq  = fill_head.seq;
      next_last = SPEC_BEATS == 1;
    end else begin
      next_pass  = src_pass_q;
      next_beam  = fill_beam_q;
      next_seq   = fill_seq_q;
      next_index = fill_index_q;
      next_last  = fill_index_q == SPEC_LAST;
    end
  end

  // Select the data by the one-hot pop, so fill beats enter as zeros
  always_comb begin
    next_data = '0;
    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      next_data = next_data | (live_head[pass].data & {AXI_DATA_W{live_pop[pass]}});
    end
  end

  // Take the candidate and its raise from the source that starts
  always_comb begin
    next_cand  = start_fill ? fill_cand : '0;
    next_raise = start_fill && fill_raise;
    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      next_cand  = next_cand | (live_cand[pass] & {SEQ_W{live_start[pass]}});
      next_raise = next_raise || (live_start[pass] && live_raise[pass]);
    end
  end

  // Follow the sample being sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q <= SRC_NONE;
      src_pass_q <= '0;
    end else if (ctrl_all_clear) begin
      src_q <= SRC_NONE;
      src_pass_q <= '0;
    end else if (a_load) begin
      src_q <= next_last ? SRC_NONE : (next_live ? SRC_LIVE : SRC_FILL);
      src_pass_q <= next_pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beam_q  <= '0;
      fill_seq_q   <= '0;
      fill_index_q <= '0;
    end else if (ctrl_all_clear) begin
      fill_beam_q  <= '0;
      fill_seq_q   <= '0;
      fill_index_q <= '0;
    end else if (start_fill || cont_fill) begin
      fill_beam_q  <= next_beam;
      fill_seq_q   <= next_seq;
      fill_index_q <= next_index + 1'b1;
    end
  end

  // Stage A
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= a_load;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_pass_q  <= next_pass;
      a_beam_q  <= next_beam;
      a_seq_q   <= next_seq;
      a_index_q <= next_index;
      a_first_q <= next_index == '0;
      a_last_q  <= next_last;
      a_live_q  <= next_live;
      a_data_q  <= next_data;
    end
  end

  // The later beats of a sample keep the candidate of its first beat
  always_ff @(posedge clk) begin
    if (a_start) begin
      a_cand_q  <= next_cand;
      a_raise_q <= next_raise;
    end
  end

  // Register the ring bases where they enter, because they arrive late and
  // only change while the search is stopped
  always_ff @(posedge clk) begin
    base_q[0] <= ctrl_rw_hist_base;
    base_q[1] <= ctrl_rw_p1_base;
    base_q[2] <= ctrl_rw_p2_base;
  end

  // Ring address of the beat
  always_comb begin
    case (a_pass_q)
      PASS_W'(0): a_base = MEM_ADDR_W'({base_q[0], PAGE_SHIFT'(0)});
      PASS_W'(1): a_base = MEM_ADDR_W'({base_q[1], PAGE_SHIFT'(0)});
      default:    a_base = MEM_ADDR_W'({base_q[2], PAGE_SHIFT'(0)});
    endcase
    if (a_pass_q == PASS_W'(0)) begin
      a_offset = MEM_ADDR_W'({a_beam_q, a_seq_q[HIST_DEPTH_W-1:0]}) << SPEC_SHIFT;
    end else begin
      a_offset = MEM_ADDR_W'({a_beam_q, a_seq_q[DEC_DEPTH_W-1:0]}) << SPEC_SHIFT;
    end
    a_offset = a_offset | MEM_ADDR_W'(a_index_q);
  end

  // A marked beat needs room for its completion record
  assign b_load = a_valid_q && (!b_valid_q || mm_rw_wr_ready) && (!a_last_q || comp_in_ready);

  // Stage B drives the memory manager
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || mm_rw_wr_ready) begin
      b_valid_q <= b_load;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_beat_q.addr <= a_base + a_offset;
      b_beat_q.data <= a_data_q;
      b_beat_q.strb <= '1;
      b_beat_q.mark <= a_last_q;
      b_pass_q <= a_pass_q;
      b_beam_q <= a_beam_q;
      b_seq_q <= a_seq_q;
      b_index_q <= a_index_q;
      b_live_q <= a_live_q;
    end
  end

  assign rw_mm_wr_valid = b_valid_q;
  assign rw_mm_wr_beat = b_beat_q;

  // Raise valid_from as the first beat goes to stage B, where the candidate
  // lies above it. The compare is made as the sample starts, against the
  // valid_from of that cycle or, with one beat a sample, against the
  // candidate that the sample leaving stage A raises it to in that cycle.
  // Nothing else moves a valid_from while a write of its ring is in flight,
  // so the result is the same as a compare made here. Comparing in this stage
  // spares every tracker a compare on the broadcast candidate.
  assign raise_armed = a_valid_q && a_first_q && a_raise_q && (!a_last_q || comp_in_ready);

  // Repeat the terms of b_load on a kept copy of b_valid_q. Synthesis would
  // otherwise merge the two flops and hang the raise at the end of the
  // enable tree of stage B, behind the memory manager's late ready.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_busy_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      b_busy_q <= 1'b0;
    end else if (!b_busy_q || mm_rw_wr_ready) begin
      b_busy_q <= b_load;
    end
  end

  assign iss_trk_raise = raise_armed && (!b_busy_q || mm_rw_wr_ready);
  assign iss_trk_pass = a_pass_q;
  assign iss_trk_beam = a_beam_q;
  assign iss_trk_cand = a_cand_q;

  // Record every marked beat in write order
  assign comp_push = b_load && a_last_q;

  always_comb begin
    comp_in.pass = a_pass_q;
    comp_in.beam = a_beam_q;
    comp_in.live = a_live_q;
    comp_in.seq  = a_seq_q;
  end

  mfrb_fifo_ram #(
    .WIDTH($bits(comp_t)),
    .DEPTH(COMP_DEPTH)
  ) u_comp_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (comp_push),
    .in_ready (comp_in_ready),
    .in_data  (comp_in),
    .out_valid(comp_out_valid),
    .out_ready(comp_pop),
    .out_data (comp_out),
    .level    (comp_level),
    .full     (comp_full),
    .empty    (comp_empty)
  );

  // Pop the head record at its completion
  assign comp_pop = comp_out_valid && ((pend_q != '0) || mm_rw_wr_done);

  // Count completions that arrive ahead of their record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else if (ctrl_all_clear) begin
      pend_q <= '0;
    end else if (mm_rw_wr_done != comp_pop) begin
      pend_q <= mm_rw_wr_done ? pend_q + 1'b1 : pend_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      cmp_valid_q <= 1'b0;
    end else if (cmp_valid_q || comp_pop) begin
      cmp_valid_q <= comp_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (comp_pop) begin
      cmp_q <= comp_out;
      cmp_next_q <= pass_wrap(comp_out.seq + 1'b1, comp_out.pass);
    end
  end

  assign cmp_trk_done = cmp_valid_q;
  assign cmp_trk_pass = cmp_q.pass;
  assign cmp_trk_beam = cmp_q.beam;
  assign cmp_trk_live = cmp_q.live;
  assign cmp_trk_next = cmp_next_q;

  assign iss_out_pass = b_pass_q;
  assign iss_out_beam = b_beam_q;
  assign iss_out_seq = b_seq_q;
  assign iss_out_index = b_index_q;
  assign iss_out_live = b_live_q;

  assign comp_unused = comp_full || (|comp_level) || (|cmp_q.seq);

  // Drop the held and remaining input while halted, once the last started
  // sample has gone out. The drop comes from a flop, so the packers and this
  // stage see it early in the cycle.
  assign sending = (src_q != SRC_NONE) || a_valid_q || b_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      drop_q <= 1'b0;
    end else if (drop_q || ctrl_all_halt) begin
      drop_q <= ctrl_all_halt && !sending;
    end
  end

  assign iss_wr_drop = drop_q;
  assign iss_wr_busy = sending || !(&live_empty) || !fill_empty;
  assign iss_wr_pending = !comp_empty || (pend_q != '0) || cmp_valid_q;

  assign held_unused = (|fill_level) || fill_full || (|live_unused);

endmodule
