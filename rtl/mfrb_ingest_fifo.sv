// Packet FIFO with commit and rollback

module mfrb_ingest_fifo #(
  parameter  int unsigned WIDTH       = 130,
  parameter  int unsigned DEPTH       = 512,
  parameter  bit          PIPELINED   = 1'b0,
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  input  logic                   wr_valid,
  input  logic [      WIDTH-1:0] wr_data,
  input  logic                   wr_commit,
  input  logic                   wr_rollback,
  output logic                   rd_valid,
  input  logic                   rd_ready,
  output logic [      WIDTH-1:0] rd_data,
  output logic [LEVEL_WIDTH-1:0] level
);

  // The level counts uncommitted and staged entries too. The writer keeps it
  // at or below DEPTH, so the RAM never wraps onto words not yet read.

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_WIDTH-1:0] ADDR_LAST = ADDR_WIDTH'(DEPTH - 1);
  localparam int unsigned READ_LATENCY = PIPELINED ? 4 : 1;

  // A pipelined part holds at most eight groups of two rows of the 128-word
  // macros that a 130-bit word takes, so deeper FIFOs are split by their top
  // address bits and the part is picked as the word enters the stage.
  localparam int unsigned PART_DEPTH_LIMIT = 2048;
  localparam int unsigned PARTS = (PIPELINED && (DEPTH > PART_DEPTH_LIMIT)) ?
      DEPTH / PART_DEPTH_LIMIT : 1;
  localparam int unsigned PART_WIDTH = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int unsigned PART_DEPTH = DEPTH / PARTS;
  localparam int unsigned PART_ADDR_WIDTH = (PARTS > 1) ? ADDR_WIDTH - PART_WIDTH : ADDR_WIDTH;

  // The stage holds every read in flight plus two entries, which keeps one
  // pop a cycle going while the read decision looks at registers only.
  localparam int unsigned STAGE_DEPTH = READ_LATENCY + 2;
  localparam int unsigned STAGE_PTR_WIDTH = $clog2(STAGE_DEPTH + 1);
  localparam logic [STAGE_PTR_WIDTH-1:0] STAGE_LAST = STAGE_PTR_WIDTH'(STAGE_DEPTH - 1);
  localparam logic [STAGE_PTR_WIDTH-1:0] STAGE_FULL = STAGE_PTR_WIDTH'(STAGE_DEPTH);

  logic                                  pop;
  logic                                  ram_read;
  logic                                  ram_landing;
  logic [          PARTS-1:0][WIDTH-1:0] part_rdata;
  logic [          WIDTH-1:0]            ram_rdata;
  logic [     ADDR_WIDTH-1:0]            wr_ptr_next;
  logic [    LEVEL_WIDTH-1:0]            uncommitted_next;
  logic [    LEVEL_WIDTH-1:0]            committed_next;
  logic [    LEVEL_WIDTH-1:0]            level_next;
  logic [STAGE_PTR_WIDTH-1:0]            stage_claimed;
  logic                                  pointer_enable;
  logic                                  count_enable;
  logic                                  track_enable;
  logic                                  stage_enable;

  logic [     ADDR_WIDTH-1:0]            wr_ptr_q;
  logic [     ADDR_WIDTH-1:0]            commit_ptr_q;
  logic [     ADDR_WIDTH-1:0]            rd_ptr_q;
  logic [    LEVEL_WIDTH-1:0]            uncommitted_q;
  logic [    LEVEL_WIDTH-1:0]            committed_q;
  logic [    LEVEL_WIDTH-1:0]            level_q;
  logic [   READ_LATENCY-1:0]            read_valid_q;
  logic [STAGE_PTR_WIDTH-1:0]            read_count_q;
  logic [          WIDTH-1:0]            stage_mem_q      [STAGE_DEPTH];
  logic [STAGE_PTR_WIDTH-1:0]            stage_head_q;
  logic [STAGE_PTR_WIDTH-1:0]            stage_tail_q;
  logic [STAGE_PTR_WIDTH-1:0]            stage_count_q;

  // Check the depth
  if (DEPTH < 2) begin : g_depth_check
    $error("mfrb_ingest_fifo needs a depth of at least two");
  end

  if (PART_DEPTH * PARTS != DEPTH) begin : g_part_check
    $error("mfrb_ingest_fifo needs a pipelined depth that is a multiple of its part depth");
  end

  // Decode the handshakes
  assign pop = rd_valid && rd_ready;
  assign stage_claimed = stage_count_q + read_count_q;
  assign ram_read = (committed_q != '0) && (stage_claimed != STAGE_FULL);

  // Move the write and commit pointers
  assign wr_ptr_next = !wr_valid ? wr_ptr_q : (wr_ptr_q == ADDR_LAST) ? '0 : wr_ptr_q + 1'b1;
  assign pointer_enable = clear || wr_valid || wr_commit || wr_rollback || ram_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      commit_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (pointer_enable) begin
      if (clear) begin
        wr_ptr_q <= '0;
        commit_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        wr_ptr_q <= wr_rollback ? commit_ptr_q : wr_ptr_next;
        if (wr_commit) begin
          commit_ptr_q <= wr_ptr_next;
        end
        if (ram_read) begin
          rd_ptr_q <= (rd_ptr_q == ADDR_LAST) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // Count uncommitted, committed and all entries
  always_comb begin
    uncommitted_next = uncommitted_q + LEVEL_WIDTH'(wr_valid);
    committed_next = committed_q - LEVEL_WIDTH'(ram_read);
    level_next = level_q + LEVEL_WIDTH'(wr_valid) - LEVEL_WIDTH'(pop);
    if (wr_commit) begin
      committed_next   = committed_next + uncommitted_next;
      uncommitted_next = '0;
    end else if (wr_rollback) begin
      level_next = level_next - uncommitted_q;
      uncommitted_next = '0;
    end
  end

  assign count_enable = clear || wr_valid || wr_commit || wr_rollback || ram_read || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncommitted_q <= '0;
      committed_q <= '0;
      level_q <= '0;
    end else if (count_enable) begin
      uncommitted_q <= clear ? '0 : uncommitted_next;
      committed_q <= clear ? '0 : committed_next;
      level_q <= clear ? '0 : level_next;
    end
  end

  // Store the entries
  // Writes pass the same request register as reads in the pipelined wrapper,
  // so a word committed in one cycle can be read in the next.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic part_read;
    logic part_write;

    if (PARTS > 1) begin : g_split
      assign part_read  = ram_read && (rd_ptr_q[ADDR_WIDTH-1-:PART_WIDTH] == PART_WIDTH'(part));
      assign part_write = wr_valid && (wr_ptr_q[ADDR_WIDTH-1-:PART_WIDTH] == PART_WIDTH'(part));
    end else begin : g_whole
      assign part_read  = ram_read;
      assign part_write = wr_valid;
    end

    mfrb_ram_1r1w #(
      .DEPTH    (PART_DEPTH),
      .WIDTH    (WIDTH),
      .PIPELINED(PIPELINED)
    ) u_ram (
      .clk  (clk),
      .re   (part_read),
      .raddr(rd_ptr_q[PART_ADDR_WIDTH-1:0]),
      .rdata(part_rdata[part]),
      .we   (part_write),
      .waddr(wr_ptr_q[PART_ADDR_WIDTH-1:0]),
      .wdata(wr_data)
    );
  end

  // Track the RAM reads in flight
  assign track_enable = clear || ram_read || (read_valid_q != '0);
  assign ram_landing  = read_valid_q[READ_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_count_q <= '0;
    end else if (track_enable) begin
      if (clear) begin
        read_valid_q <= '0;
        read_count_q <= '0;
      end else begin
        read_valid_q <= READ_LATENCY'({read_valid_q, ram_read});
        read_count_q <= read_count_q + STAGE_PTR_WIDTH'(ram_read) - STAGE_PTR_WIDTH'(ram_landing);
      end
    end
  end

  // Pick the part of each landing word
  if (PARTS > 1) begin : g_part_select
    logic [READ_LATENCY-1:0][PART_WIDTH-1:0] read_part_q;

    always_ff @(posedge clk) begin
      if (ram_read) begin
        read_part_q[0] <= rd_ptr_q[ADDR_WIDTH-1-:PART_WIDTH];
      end
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        if (read_valid_q[stage-1]) begin
          read_part_q[stage] <= read_part_q[stage-1];
        end
      end
    end

    assign ram_rdata = part_rdata[read_part_q[READ_LATENCY-1]];
  end else begin : g_one_part
    assign ram_rdata = part_rdata[0];
  end

  // Fill and drain the output stage
  assign stage_enable = clear || ram_landing || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_head_q  <= '0;
      stage_tail_q  <= '0;
      stage_count_q <= '0;
    end else if (stage_enable) begin
      if (clear) begin
        stage_head_q  <= '0;
        stage_tail_q  <= '0;
        stage_count_q <= '0;
      end else begin
        if (ram_landing) begin
          stage_tail_q <= (stage_tail_q == STAGE_LAST) ? '0 : stage_tail_q + 1'b1;
        end
        if (pop) begin
          stage_head_q <= (stage_head_q == STAGE_LAST) ? '0 : stage_head_q + 1'b1;
        end
        stage_count_q <= stage_count_q + STAGE_PTR_WIDTH'(ram_landing) - STAGE_PTR_WIDTH'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_landing) begin
      stage_mem_q[stage_tail_q] <= ram_rdata;
    end
  end

  assign rd_valid = stage_count_q != '0;
  assign rd_data = stage_mem_q[stage_head_q];
  assign level = level_q;

endmodule
