// Trial plane writer

module mfrb_trial_wr
  import mfrb_pkg::*;
  import mfrb_trial_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    ctrl_all_clear,
  input  logic        [   PAGE_W-1:0]             ctrl_plane_base,
  input  trl_ctx_t    [  NUM_CTX-1:0]             ctx_all,
  input  logic                                    iss_wr_reserve,
  output logic                                    wr_iss_ready,
  input  logic                                    snr_box_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The quiet bit only matters to peak finding.
  input  trl_info_t                               snr_box_info,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        [TRL_LANES-1:0][CODE_W-1:0] snr_box_code,
  output logic                                    trl_mm_wr_valid,
  output mm_wr_beat_t                             trl_mm_wr_beat,
  input  logic                                    mm_trl_wr_ready,
  output logic                                    wr_ctrl_busy,
  output logic                                    wr_ctrl_mem_busy
);

  localparam int unsigned WR_DEPTH = 4;
  localparam int unsigned WR_LEVEL_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned BEAT_LANE_BITS = TRL_LANES * CODE_W;
  localparam int unsigned ROW_BITS = BLOCK_LEN * CODE_W;

  logic [AXI_DATA_W-1:0] data_q;
  logic [AXI_DATA_W-1:0] data_next;
  logic beat_done;
  mm_wr_beat_t beat_push;
  // verilator lint_off UNUSEDSIGNAL
  // Only the beam and the block index are needed for the address.
  trl_ctx_t ctx_row;
  // verilator lint_on UNUSEDSIGNAL
  logic [WR_LEVEL_W-1:0] credit_q;
  logic give;

  // verilator lint_off UNUSEDSIGNAL
  // Credits bound the FIFO, so its status outputs are only checked.
  logic in_ready;
  logic [WR_LEVEL_W-1:0] level;
  logic full;
  // verilator lint_on UNUSEDSIGNAL
  logic empty;

  // Place the beat's codes in the row's half of the memory beat
  always_comb begin
    data_next = data_q;
    data_next[ROW_BITS*int'(snr_box_info.row[0])+BEAT_LANE_BITS*int'(snr_box_info.beat)+:
              BEAT_LANE_BITS] = snr_box_code;
  end

  always_ff @(posedge clk) begin
    if (snr_box_valid) begin
      data_q <= data_next;
    end
  end

  // Send the beat after the last beat of an odd row
  assign beat_done = snr_box_valid && snr_box_info.row[0] &&
                     (snr_box_info.beat == TRL_BEAT_W'(TRL_BEATS - 1));
  assign ctx_row = ctx_all[snr_box_info.tag];

  assign beat_push = '{
          addr:
          (
          MEM_ADDR_W'(ctrl_plane_base) << (12 - MEM_BEAT_SHIFT)
          ) +
          MEM_ADDR_W
          '(
          {ctx_row.beam, ctx_row.start[BLOCK_LEN_W+:PLANE_SLOT_W], snr_box_info.row[TRIAL_W-1:1]}
          ),
          data: data_next,
          strb: '1,
          mark: snr_box_info.last
      };

  mfrb_fifo #(
    .WIDTH($bits(mm_wr_beat_t)),
    .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat_done),
    .in_ready (in_ready),
    .in_data  (beat_push),
    .out_valid(trl_mm_wr_valid),
    .out_ready(mm_trl_wr_ready),
    .out_data (trl_mm_wr_beat),
    .level    (level),
    .full     (full),
    .empty    (empty)
  );

  // Reserve a FIFO entry for every row pair before it is issued
  assign give = trl_mm_wr_valid && mm_trl_wr_ready;
  assign wr_iss_ready = credit_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= WR_LEVEL_W'(WR_DEPTH);
    end else if (ctrl_all_clear) begin
      credit_q <= WR_LEVEL_W'(WR_DEPTH);
    end else if (iss_wr_reserve != give) begin
      credit_q <= iss_wr_reserve ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  assign wr_ctrl_busy = credit_q != WR_LEVEL_W'(WR_DEPTH);
  assign wr_ctrl_mem_busy = !empty;

endmodule
