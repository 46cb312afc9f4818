// RAM wrapper stimulus and scoreboard

module mfrb_prim_ram_env #(
  parameter bit          TWO_PORT  = 1'b0,
  parameter bit          PIPELINED = 1'b0,
  parameter int unsigned WIDTH    = 8,
  parameter int unsigned DEPTH    = 64,
  parameter string       NAME     = "ram"
) (
  input  logic clk,
  output int   error_count,
  output int   read_count
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT_WORDS = 8;
  localparam int unsigned LATENCY = PIPELINED ? 4 : 1;

  typedef struct {
    bit               valid;
    bit               known;
    logic [WIDTH-1:0] data;
  } pending_t;

  logic                         read_enable;
  logic        [ADDR_WIDTH-1:0] read_addr;
  logic                         write_enable;
  logic        [ADDR_WIDTH-1:0] write_addr;
  logic        [     WIDTH-1:0] write_data;
  logic        [     WIDTH-1:0] read_data;

  logic        [     WIDTH-1:0] model_mem       [int unsigned];
  pending_t                     pending_queue   [$];
  int unsigned                  collision_count;

  // Device under test
  if (TWO_PORT) begin : g_two_port
    mfrb_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .PIPELINED(PIPELINED)
    ) u_dut (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_addr),
      .rdata(read_data),
      .we   (write_enable),
      .waddr(write_addr),
      .wdata(write_data)
    );
  end else begin : g_one_port
    logic                  port_enable;
    logic                  port_write;
    logic [ADDR_WIDTH-1:0] port_addr;

    // A one-port RAM takes the write when both are asked for
    assign port_enable = read_enable || write_enable;
    assign port_write  = write_enable;
    assign port_addr   = write_enable ? write_addr : read_addr;

    mfrb_ram_sp #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .PIPELINED(PIPELINED)
    ) u_dut (
      .clk  (clk),
      .en   (port_enable),
      .we   (port_write),
      .addr (port_addr),
      .wdata(write_data),
      .rdata(read_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Draw an address, often from a few hot words to force collisions
  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom() % 2 == 0) begin
      return ADDR_WIDTH'($urandom() % HOT_WORDS);
    end
    return ADDR_WIDTH'($urandom() % DEPTH);
  endfunction

  initial begin
    error_count = 0;
    read_count = 0;
    collision_count = 0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
  end

  // Check the read that is due, update the model, drive the next cycle
  always @(posedge clk) begin
    automatic bit read_taken = read_enable && (TWO_PORT || !write_enable);
    automatic pending_t entry = '{default: '0};

    if (pending_queue.size() == LATENCY) begin
      entry = pending_queue.pop_front();
      if (entry.valid && entry.known) begin
        if (read_data != entry.data) begin
          $display("[%s] error: read %h, expected %h", NAME, read_data, entry.data);
          error_count++;
        end
        read_count++;
      end
    end

    // Sample the old word before the write lands
    entry = '{default: '0};
    entry.valid = read_taken;
    if (read_taken) begin
      entry.known = model_mem.exists(int'(read_addr));
      entry.data  = entry.known ? model_mem[int'(read_addr)] : '0;
      if (write_enable && read_addr == write_addr) begin
        collision_count++;
      end
    end
    pending_queue.push_back(entry);
    if (write_enable) begin
      model_mem[int'(write_addr)] = write_data;
    end

    read_enable  <= $urandom() % 100 < 60;
    write_enable <= $urandom() % 100 < 50;
    read_addr    <= random_addr();
    write_addr   <= random_addr();
    write_data   <= random_word();
  end

  final begin
    $display("[%s] %0d reads checked, %0d collisions", NAME, read_count, collision_count);
  end

endmodule
