// Off-chip FDMT engine checker

module mfrb_fdmt_off_chk
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
#(
  parameter int unsigned NUM_FIFOS = 7
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    ctrl_all_halt,
  input logic                                    ctrl_all_clear,
  input logic        [   PAGE_W-1:0]             ctrl_off_fdmt_base,
  input logic                                    on_off_valid,
  input fdmt_row_t                               on_off_row,
  input logic                                    off_on_ready,
  input logic                                    off_mm_rd_valid,
  input mm_rd_req_t                              off_mm_rd_req,
  input logic                                    mm_off_rd_ready,
  input logic                                    mm_off_rd_valid,
  input mm_rd_data_t                             mm_off_rd_data,
  input logic                                    off_mm_wr_valid,
  input mm_wr_beat_t                             off_mm_wr_beat,
  input logic                                    mm_off_wr_ready,
  input logic                                    mm_off_wr_done,
  input logic                                    fdmt_trl_valid,
  input fdmt_row_t                               fdmt_trl_row,
  input logic                                    trl_fdmt_ready,
  input logic                                    off_sch_done_valid,
  input fdmt_blk_t                               off_sch_done_blk,
  input logic                                    off_ctrl_idle,
  input logic                                    ctx_alloc,
  input logic        [    CTX_W-1:0]             ctx_alloc_index,
  input logic                                    ctx_sweep,
  input logic        [    CTX_W-1:0]             ctx_sweep_index,
  input logic                                    ctx_start,
  input logic        [    CTX_W-1:0]             ctx_start_index,
  input logic        [NUM_FIFOS-1:0]             fifo_push,
  input logic        [NUM_FIFOS-1:0]             fifo_in_ready,
  input logic                                    store_write,
  input logic        [     PF_W-1:0]             store_pair,
  input logic                                    store_overwrite,
  input logic        [ PF_CNT_W-1:0]             loaded_pairs,
  input logic        [ PF_CNT_W-1:0]             swept_pairs,
  input logic                                    beat_collision,
  input logic                                    window_accept,
  input logic        [    LANES-1:0]             window_lane,
  input logic        [    LANES-1:0][HIGH_W-1:0] window_high,
  input logic        [   PAIR_W-1:0]             window_base,
  input logic        [          1:0]             window_hold
);

  localparam longint unsigned PAGE_SHIFT = 64'(12 - MEM_BEAT_SHIFT);
  localparam longint unsigned BEAM_BEATS = 64'(RING_BEAM_BEATS);
  localparam longint unsigned BEAT_BYTES = 64'(MEM_BEAT_BYTES);

  // Block in flight, from its first input row to its done
  typedef struct {
    int unsigned beam;
    int unsigned pass;
    longint unsigned index;
    int unsigned lags;
    int unsigned marks_written;
    int unsigned marks_done;
    bit rows_out;
  } block_t;

  // Outstanding read run in beats
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } read_t;

  // Position of a beat in the rings
  typedef struct {
    bit ok;
    int unsigned beam;
    int unsigned pass;
    int unsigned iter;
    int unsigned slot;
  } place_t;

  block_t                 blocks         [        $];
  read_t                  reads          [        $];
  int                     mark_owner     [        $];
  int unsigned            written        [NUM_BEAMS] [NUM_PASSES];
  longint unsigned        last_raw       [NUM_BEAMS] [NUM_PASSES];
  longint unsigned        raw_offset     [NUM_BEAMS] [NUM_PASSES];
  bit                     in_block;
  bit                     ctx_swept      [  NUM_CTX];
  bit                     ctx_started    [  NUM_CTX];

  logic                   rd_fire;
  logic                   wr_fire;
  logic                   in_fire;
  logic                   out_fire;
  place_t                 wr_place;
  place_t                 rd_place;
  place_t                 rd_end_place;
  logic                   wr_slot_ok;
  logic                   wr_read_clear;
  logic                   rd_valid_ok;
  logic                   done_ok;
  logic                   first_ok;
  logic                   reserve_ok;
  logic                   window_ok;
  logic        [PF_W-1:0] store_distance;

  assign rd_fire  = off_mm_rd_valid && mm_off_rd_ready;
  assign wr_fire  = off_mm_wr_valid && mm_off_wr_ready;
  assign in_fire  = on_off_valid && off_on_ready;
  assign out_fire = fdmt_trl_valid && trl_fdmt_ready;

  function automatic int unsigned marks_of(int unsigned pass);
    return NUM_ITERATIONS - ONCHIP_LAST[pass];
  endfunction

  // Find the ring, the slot and the beam of a beat address
  function automatic place_t place_of(longint unsigned beat);
    place_t          place;
    longint unsigned base;
    longint unsigned offset;

    place = '{ok: 1'b0, beam: 0, pass: 0, iter: 0, slot: 0};
    base  = longint'(ctrl_off_fdmt_base) << PAGE_SHIFT;
    if (beat < base || beat >= base + longint'(NUM_BEAMS) * BEAM_BEATS) return place;
    place.beam = int'((beat - base) / BEAM_BEATS);
    offset = (beat - base) % BEAM_BEATS;
    for (int p = 0; p < NUM_PASSES; p++) begin
      for (int i = ONCHIP_LAST[p] + 1; i <= NUM_ITERATIONS; i++) begin
        longint unsigned first;
        longint unsigned slot_beats;

        first = longint'(RING_BASE[p][i]) / BEAT_BYTES;
        slot_beats = longint'(RING_SLOT_BYTES[p][i]) / BEAT_BYTES;
        if (offset >= first && offset < first + longint'(RING_DEPTH[p][i]) * slot_beats) begin
          place.ok   = 1'b1;
          place.pass = p;
          place.iter = i;
          place.slot = int'((offset - first) / slot_beats);
        end
      end
    end
    return place;
  endfunction

  function automatic int find_block(int unsigned beam, int unsigned pass);
    foreach (blocks[n]) begin
      if (blocks[n].beam == beam && blocks[n].pass == pass) return n;
    end
    return -1;
  endfunction

  // A block reads tile lags 1 up to its valid count, at most the ring's last
  // tile lag, so its read slots are b - 1 down to b - lags
  function automatic bit slot_read_by(block_t blk, int unsigned iter, int unsigned slot);
    int unsigned depth;
    int unsigned lags;

    depth = RING_DEPTH[blk.pass][iter];
    lags  = blk.lags;
    if (lags > (LAG_MAX[blk.pass][iter] + BLOCK_LEN - 1) / BLOCK_LEN) begin
      lags = (LAG_MAX[blk.pass][iter] + BLOCK_LEN - 1) / BLOCK_LEN;
    end
    for (int unsigned lag = 1; lag <= lags; lag++) begin
      if ((blk.index + longint'(depth) - longint'(lag)) % longint'(depth) == longint'(slot))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    int n;

    wr_place = place_of(longint'(off_mm_wr_beat.addr));
    rd_place = place_of(longint'(off_mm_rd_req.addr));
    rd_end_place = place_of(longint'(off_mm_rd_req.addr) + longint'(off_mm_rd_req.len));

    // The write goes to slot b mod depth of the one block of its beam and
    // pass, and no block in flight reads that slot
    n = find_block(wr_place.beam, wr_place.pass);
    wr_slot_ok = wr_place.ok && (n >= 0);
    if (wr_slot_ok) begin
      wr_slot_ok = (blocks[n].index % longint'(RING_DEPTH[wr_place.pass][wr_place.iter])) ==
          longint'(wr_place.slot);
      foreach (blocks[m]) begin
        if (blocks[m].beam == wr_place.beam && blocks[m].pass == wr_place.pass && slot_read_by(
                blocks[m], wr_place.iter, wr_place.slot
            )) begin
          wr_slot_ok = 1'b0;
        end
      end
    end

    // No write lands on a beat whose read data has not returned
    wr_read_clear = 1'b1;
    foreach (reads[r]) begin
      if (longint'(off_mm_wr_beat.addr) >= reads[r].addr &&
          longint'(off_mm_wr_beat.addr) < reads[r].addr + longint'(reads[r].beats)) begin
        wr_read_clear = 1'b0;
      end
    end

    // A read stays in one slot of a ring of a block in flight, and reads
    // only a slot written since the block's first block
    n = find_block(rd_place.beam, rd_place.pass);
    rd_valid_ok = rd_place.ok && rd_end_place.ok && (n >= 0) && (rd_end_place.iter == rd_place.iter) &&
        (rd_end_place.slot == rd_place.slot) && (rd_end_place.beam == rd_place.beam);
    if (rd_valid_ok) begin
      rd_valid_ok = slot_read_by(blocks[n], rd_place.iter, rd_place.slot);
    end

    // Done goes to the oldest block, after its rows and its completions
    done_ok = blocks.size() > 0;
    if (done_ok) begin
      done_ok = blocks[0].rows_out && (blocks[0].marks_written == marks_of(blocks[0].pass)) &&
          (blocks[0].marks_done == marks_of(blocks[0].pass)) &&
          (off_sch_done_blk.beam == BEAM_W'(blocks[0].beam)) &&
          (off_sch_done_blk.pass == PASS_W'(blocks[0].pass));
    end

    // One block of a beam and pass at a time
    first_ok  = find_block(int'(on_off_row.blk.beam), int'(on_off_row.blk.pass)) < 0;

    // A beat lands only in room reserved for a swept pair, never on a tile
    // still waiting to be loaded
    // Both high rows of an operation lie in the two pairs of the window
    window_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (window_lane[l] && (int'(window_high[l]) < 2 * int'(window_base) ||
                             int'(window_high[l]) > 2 * int'(window_base) + 3)) begin
        window_ok = 1'b0;
      end
    end

    store_distance = store_pair - PF_W'(loaded_pairs);
    reserve_ok = (PF_CNT_W'(store_distance) < PF_CNT_W'(swept_pairs - loaded_pairs)) && !store_overwrite;
  end

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !off_on_ready && !off_mm_rd_valid && !off_mm_wr_valid &&
                   !fdmt_trl_valid && !off_sch_done_valid);

  // Streams held under back-pressure, except when a search reset clears the engines
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    on_off_valid && !off_on_ready |=> on_off_valid && $stable(
      on_off_row
  ));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    off_mm_rd_valid && !mm_off_rd_ready |=> off_mm_rd_valid && $stable(
      off_mm_rd_req
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    off_mm_wr_valid && !mm_off_wr_ready |=> off_mm_wr_valid && $stable(
      off_mm_wr_beat
  ));

  a_trl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    fdmt_trl_valid && !trl_fdmt_ready |=> fdmt_trl_valid && $stable(
      fdmt_trl_row
  ));

  // Ring writes and reads stay inside their rings
  a_wr_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> wr_slot_ok);

  a_wr_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> &off_mm_wr_beat.strb);

  a_rd_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> rd_valid_ok);

  // No ring write overtakes an unread entry
  a_ring_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> wr_read_clear);

  // Reduce the queue checks to single bits
  // The simulator copies every variable that a property reads on each
  // evaluation, and a copied queue allocates memory. These results are public
  // so that their expressions are not folded back into the properties.
  logic reads_open  /* verilator public_flat_rd */;
  logic marks_open  /* verilator public_flat_rd */;
  logic blocks_none  /* verilator public_flat_rd */;

  always_comb begin
    reads_open  = reads.size() > 0;
    marks_open  = mark_owner.size() > 0;
    blocks_none = blocks.size() == 0;
  end

  // Read data only for requested beats, and done only when complete
  a_rd_requested :
  assert property (@(posedge clk) disable iff (!rst_n) mm_off_rd_valid |-> reads_open);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) off_sch_done_valid |-> done_ok);

  a_done_marked :
  assert property (@(posedge clk) disable iff (!rst_n) mm_off_wr_done |-> marks_open);

  // The scheduler keeps one block of a beam and pass in flight
  a_one_per_ring :
  assert property (@(posedge clk) disable iff (!rst_n) on_off_valid && !in_block |-> first_ok);

  // Prefetch room is reserved before the read, and queues never overflow
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> reserve_ok);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_push & ~fifo_in_ready) == '0);

  a_beat_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_collision);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_accept |-> window_ok);

  // The lanes take operations only from a filled hold place, in order
  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n) window_hold != 2'b10);

  a_hold_accept :
  assert property (@(posedge clk) disable iff (!rst_n) window_accept |-> window_hold[0]);

  // Idle only with no block in flight, outside halt
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    off_ctrl_idle && !ctrl_all_halt |-> blocks_none);

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> off_ctrl_idle);

  // Idle under halt holds until the halt or the clear
  a_halt_idle_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    ctrl_all_halt && off_ctrl_idle |=> off_ctrl_idle || !ctrl_all_halt);

  // The sweep and the sequencer take a context once per allocation
  a_ctx_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    ctx_sweep |-> !ctx_swept[ctx_sweep_index]);

  a_ctx_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    ctx_start |-> !ctx_started[ctx_start_index]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      ctx_swept   <= '{default: 1'b0};
      ctx_started <= '{default: 1'b0};
    end else begin
      if (ctx_alloc) begin
        ctx_swept[ctx_alloc_index]   <= 1'b0;
        ctx_started[ctx_alloc_index] <= 1'b0;
      end
      if (ctx_sweep) ctx_swept[ctx_sweep_index] <= 1'b1;
      if (ctx_start) ctx_started[ctx_start_index] <= 1'b1;
    end
  end

  // Shadow the blocks, reads and marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      blocks.delete();
      reads.delete();
      mark_owner.delete();
      in_block <= 1'b0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        for (int p = 0; p < NUM_PASSES; p++) begin
          written[b][p] = 0;
          last_raw[b][p] = 0;
          raw_offset[b][p] = 0;
        end
      end
    end else begin
      if (on_off_valid && !in_block) begin
        block_t          blk;
        int unsigned     beam;
        int unsigned     pass;
        longint unsigned raw;

        beam = int'(on_off_row.blk.beam);
        pass = int'(on_off_row.blk.pass);
        raw = longint'(on_off_row.blk.start) / longint'(BLOCK_LEN);

        // Count block numbers on past the sequence wrap within one run of blocks
        if (on_off_row.blk.first) begin
          written[beam][pass] = 0;
          raw_offset[beam][pass] = 0;
        end else if (raw < last_raw[beam][pass]) begin
          raw_offset[beam][pass] += 64'(1) << (BLOCK_W - pass);
        end
        last_raw[beam][pass] = raw;
        blk = '{
            beam: beam,
            pass: pass,
            index: raw + raw_offset[beam][pass],
            lags: written[beam][pass],
            marks_written: 0,
            marks_done: 0,
            rows_out: 1'b0
        };
        written[beam][pass] = written[beam][pass] + 1;
        blocks.push_back(blk);
      end
      if (on_off_valid && !in_block) begin
        in_block <= 1'b1;
      end
      if (in_fire && on_off_row.last) begin
        in_block <= 1'b0;
      end
      if (rd_fire) begin
        reads.push_back('{addr: longint'(off_mm_rd_req.addr), beats: int'(off_mm_rd_req.len) + 1
                        });
      end
      if (mm_off_rd_valid && reads.size() > 0) begin
        reads[0].addr  = reads[0].addr + 1;
        reads[0].beats = reads[0].beats - 1;
        if (reads[0].beats == 0) void'(reads.pop_front());
      end
      if (wr_fire && off_mm_wr_beat.mark) begin
        int n;

        n = find_block(wr_place.beam, wr_place.pass);
        if (n >= 0) begin
          blocks[n].marks_written = blocks[n].marks_written + 1;
          mark_owner.push_back(n);
        end
      end
      if (mm_off_wr_done && mark_owner.size() > 0) begin
        int owner;

        owner = mark_owner.pop_front();
        blocks[owner].marks_done = blocks[owner].marks_done + 1;
      end
      if (out_fire && fdmt_trl_row.last) begin
        foreach (blocks[n]) begin
          if (!blocks[n].rows_out && blocks[n].beam == int'(fdmt_trl_row.blk.beam) &&
              blocks[n].pass == int'(fdmt_trl_row.blk.pass)) begin
            blocks[n].rows_out = 1'b1;
          end
        end
      end
      if (off_sch_done_valid && blocks.size() > 0) begin

        void'(blocks.pop_front());
        foreach (mark_owner[m]) mark_owner[m] = mark_owner[m] - 1;
      end
    end
  end

endmodule
