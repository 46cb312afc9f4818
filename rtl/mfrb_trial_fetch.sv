// Trial plane prefetch

module mfrb_trial_fetch
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      ctrl_all_halt,
  input  logic                                      ctrl_all_clear,
  input  logic        [     PAGE_W-1:0]             ctrl_plane_base,
  input  trl_ctx_t    [    NUM_CTX-1:0]             ctx_all,
  input  logic        [        CTX_W:0]             ctx_alloc_ptr,
  output logic                                      trl_mm_rd_valid,
  output mm_rd_req_t                                trl_mm_rd_req,
  input  logic                                      mm_trl_rd_ready,
  input  logic                                      mm_trl_rd_valid,
  // verilator lint_off UNUSEDSIGNAL
  // A read error is counted by the memory manager, and the data is used as it is.
  input  mm_rd_data_t                               mm_trl_rd_data,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                      mm_trl_wr_done,
  input  logic                                      wr_fetch_mark_sent,
  output logic                                      buf_iss_ready,
  input  logic                                      iss_buf_next,
  input  logic                                      iss_buf_read,
  input  logic        [GROUP_ROW_W-1:0]             iss_buf_offset,
  input  logic                                      iss_buf_free,
  output logic        [   PREV_LEN-1:0][CODE_W-1:0] buf_box_code,
  output logic                                      fetch_ctrl_busy,
  output logic                                      fetch_ctrl_mem_busy
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned BUF_DEPTH = ENTRIES * GROUP_BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned TAG_DEPTH = ENTRIES * PREV_SLOTS;
  localparam int unsigned TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_LEVEL_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned PASS_GROUPS = NUM_GROUPS / 2;
  localparam int unsigned SLOT_BYTES = BLOCK_LEN;
  localparam int unsigned HALF_BITS = SLOT_BYTES * CODE_W;
  localparam logic [1:0] USED_MAX = 2'd2;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic slot;
  } tag_t;

  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [PASS_W-1:0] pass;
  } owner_t;

  // Block being fetched
  logic active_q;
  logic [CTX_W:0] fetch_ptr_q;
  logic [BEAM_W-1:0] beam_q;
  logic [GROUP_W-1:0] group_q;
  logic [GROUP_W-1:0] group_last_q;
  logic [PREV_SLOTS-1:0] use_q;
  logic [PREV_SLOTS-1:0][PLANE_SLOT_W-1:0] slot_index_q;

  // Per beam and pass
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][1:0] used_count_q;
  logic [NUM_BEAMS-1:0][NUM_PASSES-1:0][PENDING_W-1:0] pending_q;

  // Read buffer entries
  logic [ENTRY_W:0] entry_count_q;
  logic [ENTRY_W-1:0] entry_wr_q;
  logic [ENTRY_W-1:0] entry_rd_q;
  logic [ENTRY_W:0] iss_count_q;
  logic [ENTRY_W-1:0] entry_iss_q;
  logic [ENTRIES-1:0][1:0] remaining_q;
  logic [ENTRIES-1:0][PREV_SLOTS-1:0] entry_use_q;
  logic [PREV_SLOTS-1:0] issue_q;
  logic [ENTRY_W-1:0] issue_entry_q;
  logic [GROUP_W-1:0] issue_group_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the block fields of the context are needed here.
  trl_ctx_t ctx_next;
  // verilator lint_on UNUSEDSIGNAL
  owner_t owner_next;
  logic [1:0] used_next;
  logic [PREV_SLOTS-1:0] use_next;
  logic block_waiting;
  logic block_start;
  logic group_alloc;
  logic issue_slot;
  logic rd_offer_q;
  logic rd_take;
  logic rd_slot_next;
  logic [GROUP_W-1:0] rd_group_next;
  logic [MEM_ADDR_W-1:0] rd_addr_q;
  logic beat_take;
  logic burst_end;
  logic done_pop;
  logic done_take;
  logic done_flush_q;
  logic [DONE_LEVEL_W-1:0] owed_q;

  logic tag_in_ready;
  logic tag_out_valid;
  tag_t tag_head;
  tag_t tag_push;
  logic tag_empty;
  logic [GROUP_BEAT_W-1:0] beat_q;

  logic done_in_ready;
  logic done_out_valid;
  owner_t done_head;
  logic done_empty;

  // verilator lint_off UNUSEDSIGNAL
  // Entries bound both FIFOs, so their levels are only watched by the checker.
  logic [TAG_LEVEL_W-1:0] tag_level;
  logic tag_full;
  logic [DONE_LEVEL_W-1:0] done_level;
  logic done_full;
  // verilator lint_on UNUSEDSIGNAL

  logic [BUF_ADDR_W-1:0] buf_waddr;
  logic [BUF_ADDR_W-1:0] buf_raddr;
  logic [PREV_SLOTS-1:0][AXI_DATA_W-1:0] buf_rdata;
  logic [PREV_SLOTS-1:0] read_use_q;
  logic read_half_q;

  // Decide which earlier slots the next block uses
  assign ctx_next = ctx_all[fetch_ptr_q[CTX_W-1:0]];
  assign owner_next = '{beam: ctx_next.beam, pass: ctx_next.pass};
  assign used_next = used_count_q[owner_next.beam][owner_next.pass];
  assign use_next = ctx_next.first ? '0 : {used_next == USED_MAX, used_next != '0};
  assign block_waiting = !active_q && (fetch_ptr_q != ctx_alloc_ptr);

  // The slot of block n - 1 is read only after its marked write has
  // completed, and a block with an earlier block of its beam and pass still
  // waiting for that completion reads nothing before it.
  assign block_start = block_waiting && !ctrl_all_halt && done_in_ready && !done_flush_q &&
                       ((use_next == '0) || (pending_q[owner_next.beam][owner_next.pass] == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      fetch_ptr_q <= '0;
    end else if (ctrl_all_clear) begin
      active_q <= 1'b0;
      fetch_ptr_q <= '0;
    end else if (block_start) begin
      active_q <= 1'b1;
      fetch_ptr_q <= fetch_ptr_q + 1'b1;
    end else if (group_alloc && (group_q == group_last_q)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      logic [PLANE_SLOT_W-1:0] slot_now;
      slot_now = ctx_next.start[BLOCK_LEN_W+:PLANE_SLOT_W];
      beam_q <= owner_next.beam;
      use_q <= use_next;
      slot_index_q[0] <= slot_now - 2'd1;
      slot_index_q[1] <= slot_now - 2'd2;
      case (ctx_next.pass)
        2'd0: begin
          group_q <= '0;
          group_last_q <= GROUP_W'(PASS_GROUPS - 1);
        end
        2'd1: begin
          group_q <= GROUP_W'(PASS_GROUPS);
          group_last_q <= GROUP_W'(PASS_GROUPS + PASS_GROUPS / 2 - 1);
        end
        default: begin
          group_q <= GROUP_W'(PASS_GROUPS + PASS_GROUPS / 2);
          group_last_q <= GROUP_W'(2 * PASS_GROUPS - 1);
        end
      endcase
    end else if (group_alloc) begin
      group_q <= group_q + 1'b1;
    end
  end

  // Count blocks since the last first block, and completions owed
  assign done_pop = mm_trl_wr_done && done_out_valid;

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    for (genvar pass = 0; pass < NUM_PASSES; pass++) begin : g_pass
      logic mine_start;
      logic mine_done;

      assign mine_start = block_start && (owner_next.beam == BEAM_W'(beam)) &&
                          (owner_next.pass == PASS_W'(pass));
      assign mine_done = done_pop && (done_head.beam == BEAM_W'(beam)) &&
                         (done_head.pass == PASS_W'(pass));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used_count_q[beam][pass] <= '0;
        end else if (ctrl_all_clear) begin
          used_count_q[beam][pass] <= '0;
        end else if (mine_start) begin
          used_count_q[beam][pass] <= ctx_next.first ? 2'd1 :
              ((used_count_q[beam][pass] == USED_MAX) ? USED_MAX : used_count_q[beam][pass] + 1'b1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[beam][pass] <= '0;
        end else if (ctrl_all_clear) begin
          pending_q[beam][pass] <= '0;
        end else if (mine_start != mine_done) begin
          pending_q[beam][pass] <= mine_start ? pending_q[beam][pass] + 1'b1 :
                                                pending_q[beam][pass] - 1'b1;
        end
      end
    end
  end

  // Owners of the marked writes, in write order. A halt can leave owners of
  // blocks whose marked write was never sent, so the clear empties the FIFO.
  assign done_take = mm_trl_wr_done || done_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_flush_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      done_flush_q <= 1'b1;
    end else if (done_empty) begin
      done_flush_q <= 1'b0;
    end
  end

  mfrb_fifo #(
    .WIDTH($bits(owner_t)),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (block_start),
    .in_ready (done_in_ready),
    .in_data  (owner_next),
    .out_valid(done_out_valid),
    .out_ready(done_take),
    .out_data (done_head),
    .level    (done_level),
    .full     (done_full),
    .empty    (done_empty)
  );

  // Reserve a buffer entry for the next row group
  assign group_alloc = active_q && (issue_q == '0) && !ctrl_all_halt &&
                       (entry_count_q != (ENTRY_W + 1)'(ENTRIES)) && tag_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (ctrl_all_clear) begin
      issue_q <= '0;
    end else if (group_alloc) begin
      issue_q <= use_q;
    end else if (rd_take) begin
      issue_q <= issue_slot ? '0 : {issue_q[1], 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    if (group_alloc) begin
      issue_entry_q <= entry_wr_q;
      issue_group_q <= group_q;
    end
  end

  // Issue slot n - 1 first, then slot n - 2. Under halt no new request is
  // offered, but one already offered stays until it is taken.
  assign issue_slot = !issue_q[0];
  assign trl_mm_rd_valid = (issue_q != '0) && (rd_offer_q || (!ctrl_all_halt && tag_in_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_offer_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      rd_offer_q <= 1'b0;
    end else begin
      rd_offer_q <= trl_mm_rd_valid && !mm_trl_rd_ready;
    end
  end

  // Form the address of the next request ahead of it, so that the plane base
  // does not reach the request port through the adder
  assign rd_slot_next  = group_alloc ? !use_q[0] : 1'b1;
  assign rd_group_next = group_alloc ? group_q : issue_group_q;

  always_ff @(posedge clk) begin
    if (group_alloc || (rd_take && !issue_slot)) begin
      rd_addr_q <= (MEM_ADDR_W'(ctrl_plane_base) << (12 - MEM_BEAT_SHIFT)) +
          MEM_ADDR_W'({beam_q, slot_index_q[rd_slot_next], rd_group_next, GROUP_BEAT_W'(0)});
    end
  end

  assign trl_mm_rd_req = '{addr: rd_addr_q, len: MM_REQ_LEN_W'(GROUP_BEATS - 1)};
  assign rd_take = trl_mm_rd_valid && mm_trl_rd_ready;
  assign tag_push = '{entry: issue_entry_q, slot: issue_slot};

  mfrb_fifo #(
    .WIDTH($bits(tag_t)),
    .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rd_take),
    .in_ready (tag_in_ready),
    .in_data  (tag_push),
    .out_valid(tag_out_valid),
    .out_ready(burst_end),
    .out_data (tag_head),
    .level    (tag_level),
    .full     (tag_full),
    .empty    (tag_empty)
  );

  // Store returning beats by their tag
  assign beat_take = mm_trl_rd_valid && tag_out_valid;
  assign burst_end = beat_take && mm_trl_rd_data.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (ctrl_all_clear) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= burst_end ? '0 : beat_q + 1'b1;
    end
  end

  assign buf_waddr = {tag_head.entry, beat_q};
  assign buf_raddr = {entry_rd_q, iss_buf_offset[GROUP_ROW_W-1:1]};

  for (genvar slot = 0; slot < PREV_SLOTS; slot++) begin : g_buf
    mfrb_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
    ) u_buf_ram (
      .clk  (clk),
      .re   (iss_buf_read),
      .raddr(buf_raddr),
      .rdata(buf_rdata[slot]),
      .we   (beat_take && (tag_head.slot == 1'(slot))),
      .waddr(buf_waddr),
      .wdata(mm_trl_rd_data.data)
    );
  end

  // Track the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_count_q <= '0;
      entry_wr_q <= '0;
      entry_rd_q <= '0;
    end else if (ctrl_all_clear) begin
      entry_count_q <= '0;
      entry_wr_q <= '0;
      entry_rd_q <= '0;
    end else begin
      if (group_alloc) begin
        entry_wr_q <= entry_wr_q + 1'b1;
      end
      if (iss_buf_free) begin
        entry_rd_q <= entry_rd_q + 1'b1;
      end
      if (group_alloc != iss_buf_free) begin
        entry_count_q <= group_alloc ? entry_count_q + 1'b1 : entry_count_q - 1'b1;
      end
    end
  end

  // Rows are issued one group ahead of the delayed buffer reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_count_q <= '0;
      entry_iss_q <= '0;
    end else if (ctrl_all_clear) begin
      iss_count_q <= '0;
      entry_iss_q <= '0;
    end else begin
      if (iss_buf_next) begin
        entry_iss_q <= entry_iss_q + 1'b1;
      end
      if (group_alloc != iss_buf_next) begin
        iss_count_q <= group_alloc ? iss_count_q + 1'b1 : iss_count_q - 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic mine_alloc;
    logic mine_end;

    assign mine_alloc = group_alloc && (entry_wr_q == ENTRY_W'(entry));
    assign mine_end   = burst_end && (tag_head.entry == ENTRY_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        remaining_q[entry] <= '0;
        entry_use_q[entry] <= '0;
      end else if (ctrl_all_clear) begin
        remaining_q[entry] <= '0;
        entry_use_q[entry] <= '0;
      end else if (mine_alloc) begin
        remaining_q[entry] <= 2'(use_q[0]) + 2'(use_q[1]);
        entry_use_q[entry] <= use_q;
      end else if (mine_end) begin
        remaining_q[entry] <= remaining_q[entry] - 1'b1;
      end
    end
  end

  assign buf_iss_ready = (iss_count_q != '0) && (remaining_q[entry_iss_q] == '0);

  // Pick the row's half of each beat, zero for a slot that is not used
  always_ff @(posedge clk) begin
    if (iss_buf_read) begin
      read_use_q  <= entry_use_q[entry_rd_q];
      read_half_q <= iss_buf_offset[0];
    end
  end

  always_comb begin
    for (int slot = 0; slot < PREV_SLOTS; slot++) begin
      logic [HALF_BITS-1:0] half;
      half = read_half_q ? buf_rdata[slot][HALF_BITS+:HALF_BITS] : buf_rdata[slot][HALF_BITS-1:0];
      if (!read_use_q[slot]) begin
        half = '0;
      end
      for (int index = 0; index < SLOT_BYTES; index++) begin
        buf_box_code[(PREV_SLOTS-1-slot)*SLOT_BYTES+index] = half[CODE_W*index+:CODE_W];
      end
    end
  end

  assign fetch_ctrl_busy = active_q || (issue_q != '0) || !tag_empty || !done_empty ||
                           (entry_count_q != '0);
  // Count the marked writes sent and not yet completed. Only these owe a
  // completion under halt, because the rest of a started block waits behind
  // the halted engines.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (ctrl_all_clear) begin
      owed_q <= '0;
    end else if (wr_fetch_mark_sent != mm_trl_wr_done) begin
      owed_q <= wr_fetch_mark_sent ? owed_q + 1'b1 : owed_q - 1'b1;
    end
  end

  assign fetch_ctrl_mem_busy = !tag_empty || (owed_q != '0) || rd_offer_q;

endmodule
