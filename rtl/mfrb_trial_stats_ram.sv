// Trial row statistics RAM

module mfrb_trial_stats_ram #(
  parameter  int unsigned DEPTH  = 1024,
  parameter  int unsigned WIDTH  = 39,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              ctrl_all_clear,
  input  logic              stat_ram_read,
  input  logic [ADDR_W-1:0] stat_ram_raddr,
  input  logic              stat_ram_write,
  input  logic [ADDR_W-1:0] stat_ram_waddr,
  input  logic [ WIDTH-1:0] stat_ram_wdata,
  output logic [ WIDTH-1:0] ram_stat_rdata,
  output logic              ram_stat_busy
);

  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned PART_DEPTH = DEPTH / PARTS;
  localparam int unsigned PART_ADDR_W = ADDR_W - PART_W;
  localparam int unsigned WRAP_LATENCY = 4;
  localparam int unsigned PICK_STAGE = 2 + WRAP_LATENCY;
  localparam int unsigned SPREAD_DEPTH = 16384;
  localparam bit SPREAD = PART_DEPTH >= SPREAD_DEPTH;

  logic                                 read_q;
  logic [  ADDR_W-1:0]                  read_addr_q;
  logic                                 write_valid_q;
  logic [  ADDR_W-1:0]                  write_addr_q;
  logic [   WIDTH-1:0]                  write_word_q;
  logic                                 write_go;
  logic                                 request;
  logic [  ADDR_W-1:0]                  request_addr;

  logic [   PARTS-1:0]                  part_enable_q;
  logic [   PARTS-1:0]                  part_write_q;
  logic [   PARTS-1:0][PART_ADDR_W-1:0] part_addr_q;
  logic [   PARTS-1:0][      WIDTH-1:0] part_wdata_q;
  logic [   PARTS-1:0][      WIDTH-1:0] part_rdata;
  logic [PICK_STAGE:2]                  track_valid_q;
  logic [PICK_STAGE:2][     PART_W-1:0] track_part_q;

  if ((PART_DEPTH * PARTS) != DEPTH) begin : g_depth_check
    $error("mfrb_trial_stats_ram needs a depth that is a multiple of 4");
  end

  // Register the read at issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      read_q <= 1'b0;
    end else if (stat_ram_read || read_q) begin
      read_q <= stat_ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_ram_read) begin
      read_addr_q <= stat_ram_raddr;
    end
  end

  // Hold the write-back while a row is read. Rows are issued at least four
  // cycles apart and each writes once, so the held word goes out in the next
  // cycle and no second word arrives before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      write_valid_q <= 1'b0;
    end else if (stat_ram_write || write_go) begin
      write_valid_q <= stat_ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_ram_write) begin
      write_addr_q <= stat_ram_waddr;
      write_word_q <= stat_ram_wdata;
    end
  end

  assign write_go = write_valid_q && !read_q;
  assign request = read_q || write_go;
  assign request_addr = read_q ? read_addr_q : write_addr_q;

  // Copy the request into one register per part, so that no register
  // drives all 64 macros of the full configuration
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic hit;

    assign hit = request && (request_addr[ADDR_W-1-:PART_W] == PART_W'(part));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_enable_q[part] <= 1'b0;
      end else if (ctrl_all_clear) begin
        part_enable_q[part] <= 1'b0;
      end else if (hit || part_enable_q[part]) begin
        part_enable_q[part] <= hit;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        part_write_q[part] <= !read_q;
        part_addr_q[part]  <= request_addr[PART_ADDR_W-1:0];
        part_wdata_q[part] <= write_word_q;
      end
    end

    // A part spread over more than eight macros takes the pipelined wrapper,
    // which registers the request again beside each group of eight macros
    // and their read data before its select. A smaller part is read
    // directly and its data is delayed to the same latency, because the
    // pipelined wrapper needs more than eight macro rows.
    if (SPREAD) begin : g_spread
      mfrb_ram_sp #(
        .DEPTH    (PART_DEPTH),
        .WIDTH    (WIDTH),
        .PIPELINED(1'b1)
      ) u_part_ram (
        .clk  (clk),
        .en   (part_enable_q[part]),
        .we   (part_write_q[part]),
        .addr (part_addr_q[part]),
        .wdata(part_wdata_q[part]),
        .rdata(part_rdata[part])
      );
    end else begin : g_local
      logic [WIDTH-1:0] direct_rdata;
      logic [WRAP_LATENCY-2:0][WIDTH-1:0] delay_q;

      mfrb_ram_sp #(
        .DEPTH(PART_DEPTH),
        .WIDTH(WIDTH)
      ) u_part_ram (
        .clk  (clk),
        .en   (part_enable_q[part]),
        .we   (part_write_q[part]),
        .addr (part_addr_q[part]),
        .wdata(part_wdata_q[part]),
        .rdata(direct_rdata)
      );

      always_ff @(posedge clk) begin
        if (track_valid_q[3]) begin
          delay_q[0] <= direct_rdata;
        end
        for (int stage = 1; stage < WRAP_LATENCY - 1; stage++) begin
          if (track_valid_q[3+stage]) begin
            delay_q[stage] <= delay_q[stage-1];
          end
        end
      end

      assign part_rdata[part] = delay_q[WRAP_LATENCY-2];
    end
  end

  // Follow each read to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[PICK_STAGE-1:2], read_q};
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      track_part_q[2] <= read_addr_q[ADDR_W-1-:PART_W];
    end
    for (int stage = 3; stage <= PICK_STAGE; stage++) begin
      if (track_valid_q[stage-1]) begin
        track_part_q[stage] <= track_part_q[stage-1];
      end
    end
  end

  // Select the part in a register of its own
  always_ff @(posedge clk) begin
    if (track_valid_q[PICK_STAGE]) begin
      ram_stat_rdata <= part_rdata[track_part_q[PICK_STAGE]];
    end
  end

  assign ram_stat_busy = read_q || write_valid_q || (part_enable_q != '0) || (track_valid_q != '0);

endmodule
