// Overflow gap queue of one pass

module mfrb_ring_gapq
  import mfrb_pkg::*;
#(
  parameter  int unsigned PASS    = 0,
  parameter  int unsigned DEPTH   = GAP_QUEUE_DEPTH,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 ctrl_all_clear,
  input  logic                 pack_gapq_push,
  input  logic [   BEAM_W-1:0] pack_gapq_beam,
  input  logic [    SEQ_W-1:0] pack_gapq_seq,
  input  logic [    GAP_W-1:0] pack_gapq_count,
  output logic                 gapq_pack_room,
  input  logic [NUM_BEAMS-1:0] trk_gapq_active,
  input  logic [NUM_BEAMS-1:0] trk_gapq_skip,
  output logic                 gapq_trk_take,
  output logic [   BEAM_W-1:0] gapq_trk_beam,
  output logic [    SEQ_W-1:0] gapq_trk_seq,
  output logic [    SEQ_W-1:0] gapq_trk_next,
  output logic [    GAP_W-1:0] gapq_trk_count,
  output logic                 gapq_fill_urgent,
  output logic [   BEAM_W-1:0] gapq_fill_urgent_beam,
  output logic                 gapq_wr_empty
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] ADDR_LAST = ADDR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);

  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [SEQ_W-1:0]  seq;
    logic [GAP_W-1:0]  count;
  } gap_entry_t;

  gap_entry_t               push_entry;
  gap_entry_t               ram_rdata;
  logic                     ram_read;
  logic                     ram_write;
  logic       [LEVEL_W-1:0] ram_count_next;
  logic                     head_blocked;
  logic                     head_stale;
  logic                     release_head;

  logic       [ ADDR_W-1:0] write_ptr_q;
  logic       [ ADDR_W-1:0] read_ptr_q;
  logic       [LEVEL_W-1:0] ram_count_q;
  logic                     read_pending_q;
  logic                     room_q;
  logic                     head_valid_q;
  gap_entry_t               head_q;
  logic                     take_q;
  gap_entry_t               take_entry_q;
  logic       [  SEQ_W-1:0] take_next_q;

  // Write every pushed gap to the RAM. The packer pushes only when the room
  // flag allowed it, and the pointers meet only on an empty or full RAM, so
  // a read and a write never share an address.
  assign push_entry.beam = pack_gapq_beam;
  assign push_entry.seq = pack_gapq_seq;
  assign push_entry.count = pack_gapq_count;
  assign ram_write = pack_gapq_push;

  // Read the next entry once the head register is free
  assign ram_read = (ram_count_q != '0) && !head_valid_q && !read_pending_q;

  mfrb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH($bits(gap_entry_t))
  ) u_ram (
    .clk  (clk),
    .re   (ram_read),
    .raddr(read_ptr_q),
    .rdata(ram_rdata),
    .we   (ram_write),
    .waddr(write_ptr_q),
    .wdata(push_entry)
  );

  // Advance the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (ctrl_all_clear) begin
      write_ptr_q <= '0;
    end else if (ram_write) begin
      write_ptr_q <= (write_ptr_q == ADDR_LAST) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (ctrl_all_clear) begin
      read_ptr_q <= '0;
    end else if (ram_read) begin
      read_ptr_q <= (read_ptr_q == ADDR_LAST) ? '0 : read_ptr_q + 1'b1;
    end
  end

  // Count the RAM entries and flag room for one more
  assign ram_count_next = ram_count_q + LEVEL_W'(ram_write) - LEVEL_W'(ram_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
      room_q      <= 1'b0;
    end else if (ctrl_all_clear) begin
      ram_count_q <= '0;
      room_q      <= 1'b1;
    end else if (ram_write || ram_read || !room_q) begin
      ram_count_q <= ram_count_next;
      room_q      <= ram_count_next != LEVEL_FULL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      read_pending_q <= 1'b0;
    end else if (ram_read || read_pending_q) begin
      read_pending_q <= ram_read;
    end
  end

  // Hand the head to its tracker once the beam has no fill of its own, or
  // at once when the tracker will drop it as a leftover of an earlier epoch
  assign head_stale   = trk_gapq_skip[head_q.beam];
  assign head_blocked = trk_gapq_active[head_q.beam] && !head_stale;
  assign release_head = head_valid_q && !take_q && !head_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      head_valid_q <= 1'b0;
    end else if (read_pending_q || release_head) begin
      head_valid_q <= read_pending_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (ctrl_all_clear) begin
      head_q <= '0;
    end else if (read_pending_q) begin
      head_q <= ram_rdata;
    end
  end

  // Register the hand-over with the end of the gap, so that the trackers
  // load it straight into their fill registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      take_q <= 1'b0;
    end else if (take_q || release_head) begin
      take_q <= release_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_entry_q <= '0;
      take_next_q  <= '0;
    end else if (ctrl_all_clear) begin
      take_entry_q <= '0;
      take_next_q  <= '0;
    end else if (release_head) begin
      take_entry_q <= head_q;
      take_next_q  <= pass_wrap(head_q.seq + SEQ_W'(head_q.count), PASS_W'(PASS));
    end
  end

  assign gapq_pack_room = room_q;
  assign gapq_trk_take = take_q;
  assign gapq_trk_beam = take_entry_q.beam;
  assign gapq_trk_seq = take_entry_q.seq;
  assign gapq_trk_next = take_next_q;
  assign gapq_trk_count = take_entry_q.count;

  // Ask for the fill that holds up the head first
  assign gapq_fill_urgent = head_valid_q && head_blocked;
  assign gapq_fill_urgent_beam = head_q.beam;

  assign gapq_wr_empty = (ram_count_q == '0) && !read_pending_q && !head_valid_q && !take_q;

endmodule
