// FDMT on-chip row output

module mfrb_fdmt_on_out
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 ctrl_all_clear,
  input  logic                                 seq_out_start,
  input  fdmt_blk_t                            seq_out_blk,
  input  logic                                 seq_out_complete,
  input  logic      [          1:0][POS_W-1:0] lan_out_written,
  output buf_rd_t   [BUF_PORTS-1:0]            out_buf_rd,
  input  row_t      [BUF_PORTS-1:0]            buf_out_rdata,
  output logic                                 on_off_valid,
  output fdmt_row_t                            on_off_row,
  input  logic                                 off_on_ready,
  output logic                                 out_seq_busy
);

  // A read is registered once before the buffer. The queue is deep enough for
  // every read in flight plus the row being sent, so the reader keeps one row
  // a cycle.
  localparam int unsigned READ_DELAY = BUF_READ_LATENCY + 1;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned FLIGHT_W = $clog2(READ_DELAY + 1);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // Row in flight from the buffer
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic             last;
    logic             group;
    logic             bank;
  } read_t;

  logic                                     active_q;
  logic                                     complete_q;
  fdmt_blk_t                                blk_q;
  logic      [        ROW_W-1:0]            row_q;
  logic      [        ROW_W-1:0]            row_last_q;
  logic      [      COUNT_W-1:0]            left_q;
  logic                                     group_q;
  logic                                     have_sub_q;
  logic      [              1:0][POS_W-1:0] read_pos_q;

  logic                                     subq_valid;
  sub_rec_t                                 subq_rec;
  logic                                     subq_pop;
  logic                                     subq_done;
  logic      [    SUB_IDX_W-1:0]            subq_base;
  logic      [    SUB_IDX_W-1:0]            subq_entries;

  logic                                     row_ready;
  logic                                     issue;
  logic      [   READ_DELAY-1:0]            read_valid_q;
  read_t                                    read_q        [READ_DELAY];
  buf_rd_t   [    BUF_PORTS-1:0]            request_q;
  logic      [     FLIGHT_W-1:0]            in_flight;

  fdmt_row_t [  QUEUE_DEPTH-1:0]            queue_mem_q;
  logic      [  QUEUE_PTR_W-1:0]            queue_wr_q;
  logic      [  QUEUE_PTR_W-1:0]            queue_rd_q;
  logic      [QUEUE_LEVEL_W-1:0]            queue_level_q;
  logic                                     queue_push;
  logic                                     queue_pop;
  fdmt_row_t                                queue_in;
  row_t                                     read_row;
  logic                                     rec_unused;

  // Walk the sub-bands of the last on-chip iteration
  assign subq_base = SUB_IDX_W'(SUB_BASE[seq_out_blk.pass][ONCHIP_LAST[seq_out_blk.pass]]);
  assign subq_entries = SUB_IDX_W'(NUM_CHANNELS >> ONCHIP_LAST[seq_out_blk.pass]);

  mfrb_fdmt_on_subq #(
    .STEP(1)
  ) u_subq (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .seq_subq_start  (seq_out_start),
    .seq_subq_base   (subq_base),
    .seq_subq_entries(subq_entries),
    .subq_seq_valid  (subq_valid),
    .subq_seq_rec    (subq_rec),
    .seq_subq_pop    (subq_pop),
    .subq_seq_done   (subq_done)
  );

  assign rec_unused = ^{subq_rec.ordinal[SUB_IDX_W-1:1], subq_rec.first, subq_rec.count_odd,
                       subq_rec.first_odd, subq_rec.split_start, subq_rec.split_second,
                       subq_rec.split_third, subq_rec.ratio, subq_rec.ratio_twice};

  // Take the next sub-band when the current one is used up
  assign subq_pop = active_q && subq_valid && (!have_sub_q || (issue && (left_q == COUNT_W'(1))));

  // Read a row once it is written and the queue has room for it
  assign row_ready = complete_q || (read_pos_q[group_q] < lan_out_written[group_q]);

  // Count the reads in flight
  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < READ_DELAY; stage++) begin
      in_flight = in_flight + FLIGHT_W'(read_valid_q[stage]);
    end
  end

  assign issue = active_q && have_sub_q && row_ready &&
                 ((queue_level_q + QUEUE_LEVEL_W'(in_flight)) <
                  QUEUE_LEVEL_W'(QUEUE_DEPTH - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      complete_q <= 1'b0;
      row_q <= '0;
      row_last_q <= '0;
      left_q <= '0;
      group_q <= 1'b0;
      have_sub_q <= 1'b0;
      read_pos_q <= '0;
    end else if (ctrl_all_clear) begin
      active_q <= 1'b0;
      complete_q <= 1'b0;
      row_q <= '0;
      row_last_q <= '0;
      left_q <= '0;
      group_q <= 1'b0;
      have_sub_q <= 1'b0;
      read_pos_q <= '0;
    end else if (seq_out_start) begin
      active_q <= 1'b1;
      complete_q <= 1'b0;
      row_q <= '0;
      row_last_q <= ROW_W'(ROW_TOTAL[seq_out_blk.pass][ONCHIP_LAST[seq_out_blk.pass]] - 1);
      have_sub_q <= 1'b0;
      read_pos_q <= '0;
    end else begin
      if (seq_out_complete) begin
        complete_q <= 1'b1;
      end
      if (issue) begin
        row_q <= row_q + 1'b1;
        read_pos_q[group_q] <= read_pos_q[group_q] + 1'b1;
        if (row_q == row_last_q) begin
          active_q <= 1'b0;
        end
      end
      if (subq_pop) begin
        have_sub_q <= 1'b1;
        left_q <= subq_rec.count;
        group_q <= subq_rec.ordinal[0];
      end else if (issue) begin
        left_q <= left_q - 1'b1;
        if (left_q == COUNT_W'(1)) begin
          have_sub_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_out_start) begin
      blk_q <= seq_out_blk;
    end
  end

  // Read the row from its parity and bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (ctrl_all_clear) begin
      request_q <= '0;
    end else begin
      for (int port = 0; port < BUF_PORTS; port++) begin
        request_q[port].re <= issue && (port == buf_port(
            32'(group_q), 32'(read_pos_q[group_q][0])
        ));
        if (issue) begin
          request_q[port].addr <= BUF_ADDR_W'(read_pos_q[group_q] >> 1);
        end
      end
    end
  end

  assign out_buf_rd = request_q;

  // Follow each read until its data returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[READ_DELAY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_q[0].row   <= row_q;
      read_q[0].last  <= row_q == row_last_q;
      read_q[0].group <= group_q;
      read_q[0].bank  <= read_pos_q[group_q][0];
    end
  end

  for (genvar stage = 1; stage < READ_DELAY; stage++) begin : g_read
    always_ff @(posedge clk) begin
      if (read_valid_q[stage-1]) begin
        read_q[stage] <= read_q[stage-1];
      end
    end
  end

  // Sign-extend the samples to 16 bits
  assign read_row = buf_out_rdata[buf_port(
      32'(read_q[READ_DELAY-1].group), 32'(read_q[READ_DELAY-1].bank)
  )];

  always_comb begin
    queue_in.blk  = blk_q;
    queue_in.row  = read_q[READ_DELAY-1].row;
    queue_in.last = read_q[READ_DELAY-1].last;
    for (int t = 0; t < BLOCK_LEN; t++) begin
      queue_in.sample[t] = FDMT_WORD_W'(signed'(read_row[t]));
    end
  end

  // Queue rows for the off-chip engine
  assign queue_push = read_valid_q[READ_DELAY-1];
  assign queue_pop  = on_off_valid && off_on_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_level_q <= '0;
    end else if (ctrl_all_clear) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_level_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      if (queue_push != queue_pop) begin
        queue_level_q <= queue_push ? queue_level_q + 1'b1 : queue_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_mem_q[queue_wr_q] <= queue_in;
    end
  end

  assign on_off_valid = queue_level_q != '0;
  assign on_off_row   = queue_mem_q[queue_rd_q];
  assign out_seq_busy = active_q || (read_valid_q != '0) || (queue_level_q != '0) || !subq_done;

endmodule
