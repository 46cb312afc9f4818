// FDMT input block buffers

module mfrb_fdmt_on_inbuf
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  logic                                           ctrl_all_clear,
  input  logic                                           rd_on_valid,
  input  fdmt_in_beat_t                                  rd_on_beat,
  output logic                                           on_rd_ready,
  output logic                                           inb_seq_valid,
  output fdmt_blk_t                                      inb_seq_blk,
  output logic                                           inb_seq_half,
  input  logic                                           seq_inb_take,
  input  logic                                           seq_inb_release,
  input  logic                                           ini_inb_re,
  input  logic          [ IN_BEAT_W-1:0]                 ini_inb_beat,
  output logic          [IN_SAMPLES-1:0][AXI_DATA_W-1:0] inb_ini_rdata,
  output logic                                           inb_ctrl_idle
);

  localparam logic [IN_BEAT_W-1:0] LAST_BEAT = IN_BEAT_W'(SPEC_BEATS - 1);

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FULL,
    HALF_BUSY
  } half_state_e;

  half_state_e [                1:0] half_state_q;
  fdmt_blk_t   [                1:0] half_blk_q;
  logic                              fill_half_q;
  logic                              take_half_q;
  logic        [IN_SAMPLE_IDX_W-1:0] fill_sample_q;
  logic        [      IN_BEAT_W-1:0] fill_beat_q;
  logic                              accept_q;
  logic                              fire;
  logic                              close;
  logic        [      IN_ADDR_W-1:0] write_addr;
  logic        [      IN_ADDR_W-1:0] read_addr;
  logic                              take_fire;
  logic                              sample_unused;
  logic                              release_fire;

  // Accept beats while the fill half is free, never in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else if (!accept_q) begin
      accept_q <= 1'b1;
    end
  end

  assign on_rd_ready = accept_q && (half_state_q[fill_half_q] == HALF_FREE);
  assign fire = rd_on_valid && on_rd_ready;
  assign close = fire && rd_on_beat.last;
  assign sample_unused = ^rd_on_beat.sample;

  // Count samples and beats of the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sample_q <= '0;
      fill_beat_q   <= '0;
    end else if (ctrl_all_clear || close) begin
      fill_sample_q <= '0;
      fill_beat_q   <= '0;
    end else if (fire) begin
      if (fill_beat_q == LAST_BEAT) begin
        fill_beat_q   <= '0;
        fill_sample_q <= fill_sample_q + 1'b1;
      end else begin
        fill_beat_q <= fill_beat_q + 1'b1;
      end
    end
  end

  // Track both halves
  assign take_fire = seq_inb_take && (half_state_q[take_half_q] == HALF_FULL);
  assign release_fire = seq_inb_release && (half_state_q[take_half_q] == HALF_BUSY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q <= {HALF_FREE, HALF_FREE};
      fill_half_q  <= 1'b0;
      take_half_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      half_state_q <= {HALF_FREE, HALF_FREE};
      fill_half_q  <= 1'b0;
      take_half_q  <= 1'b0;
    end else begin
      if (close) begin
        half_state_q[fill_half_q] <= HALF_FULL;
        fill_half_q <= !fill_half_q;
      end
      if (take_fire) begin
        half_state_q[take_half_q] <= HALF_BUSY;
      end
      if (release_fire) begin
        half_state_q[take_half_q] <= HALF_FREE;
        take_half_q <= !take_half_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      half_blk_q[fill_half_q] <= rd_on_beat.blk;
    end
  end

  assign inb_seq_valid = half_state_q[take_half_q] == HALF_FULL;
  assign inb_seq_blk = half_blk_q[take_half_q];
  assign inb_seq_half = take_half_q;
  assign inb_ctrl_idle = (half_state_q == {HALF_FREE, HALF_FREE}) && (fill_sample_q == '0) &&
                         (fill_beat_q == '0);

  // One bank per sample, so a read returns all samples of 64 channels
  if (SPEC_BEATS > 1) begin : g_wide_addr
    assign write_addr = {fill_half_q, fill_beat_q};
    assign read_addr  = {take_half_q, ini_inb_beat};
  end else begin : g_narrow_addr
    logic beat_unused;

    assign write_addr  = fill_half_q;
    assign read_addr   = take_half_q;
    assign beat_unused = ^{fill_beat_q, ini_inb_beat};
  end

  // Register the write beat once per group of banks. Only one bank takes a
  // beat, so the banks of a group share one data register and keep their own
  // enable and address, and the RAMs take these registers as their write input.
  localparam int unsigned GROUP_BANKS = 5;
  localparam int unsigned WRITE_GROUPS = (IN_SAMPLES + GROUP_BANKS - 1) / GROUP_BANKS;

  logic [  IN_SAMPLES-1:0]                 bank_hit;
  logic [WRITE_GROUPS-1:0]                 group_hit;
  logic [  IN_SAMPLES-1:0]                 bank_write_q;
  logic [  IN_SAMPLES-1:0][ IN_ADDR_W-1:0] bank_addr_q;
  logic [WRITE_GROUPS-1:0][AXI_DATA_W-1:0] group_data_q;

  for (genvar sample = 0; sample < IN_SAMPLES; sample ++) begin : g_bank_hit
    assign bank_hit[sample] = fire && (fill_sample_q == IN_SAMPLE_IDX_W'(sample));
  end

  for (genvar group = 0; group < WRITE_GROUPS; group++) begin : g_group_hit
    localparam int unsigned FIRST = group * GROUP_BANKS;
    localparam int unsigned COUNT = (FIRST + GROUP_BANKS <= IN_SAMPLES) ?
        GROUP_BANKS : IN_SAMPLES - FIRST;

    assign group_hit[group] = |bank_hit[FIRST+:COUNT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_q <= '0;
    end else if (fire || (bank_write_q != '0)) begin
      bank_write_q <= bank_hit;
    end
  end

  for (genvar sample = 0; sample < IN_SAMPLES; sample ++) begin : g_bank_addr
    always_ff @(posedge clk) begin
      if (bank_hit[sample]) begin
        bank_addr_q[sample] <= write_addr;
      end
    end
  end

  for (genvar group = 0; group < WRITE_GROUPS; group++) begin : g_group_data
    always_ff @(posedge clk) begin
      if (group_hit[group]) begin
        group_data_q[group] <= rd_on_beat.data;
      end
    end
  end

  for (genvar sample = 0; sample < IN_SAMPLES; sample ++) begin : g_bank
    mfrb_ram_1r1w #(
      .DEPTH           (IN_DEPTH),
      .WIDTH           (AXI_DATA_W),
      .PIPELINED       (1'b1),
      .REGISTER_WRITE  (1'b0),
      .EXPECTED_LATENCY(BUF_READ_LATENCY)
    ) u_ram (
      .clk  (clk),
      .re   (ini_inb_re),
      .raddr(read_addr),
      .rdata(inb_ini_rdata[sample]),
      .we   (bank_write_q[sample]),
      .waddr(bank_addr_q[sample]),
      .wdata(group_data_q[sample/GROUP_BANKS])
    );
  end

endmodule
