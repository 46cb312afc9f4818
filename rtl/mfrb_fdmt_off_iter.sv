// Off-chip FDMT iteration sequencer

module mfrb_fdmt_off_iter
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_off_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 clear,
  input  logic                 start_valid,
  input  logic    [ CTX_W-1:0] start_ctx,
  input  logic    [PASS_W-1:0] start_pass,
  input  logic                 start_half,
  output logic                 start_ready,
  output logic                 last_iter,
  output logic                 read_half,
  output logic                 op_valid,
  output off_op_t              op,
  input  logic                 op_ready
);

  localparam int unsigned OFF_W = ROW_IDX_W + 3;
  localparam logic [ITER_W-1:0] ITER_LAST = ITER_W'(NUM_ITERATIONS);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_INDEX,
    SEQ_READ,
    SEQ_INIT,
    SEQ_RUN
  } seq_state_e;

  seq_state_e                  state_q;
  logic        [    CTX_W-1:0] ctx_q;
  logic        [   PASS_W-1:0] pass_q;
  logic        [   ITER_W-1:0] iter_q;
  logic                        half_q;
  logic        [    SUB_W-1:0] sub_q;
  logic        [    SUB_W-1:0] sub_out_q;
  logic        [    SUB_W-1:0] sub_low_q;
  logic        [  DELAY_W-1:0] first_q;
  logic        [    DELAY_W:0] count_q;
  logic        [ROW_IDX_W-1:0] out_base_q;
  logic        [  SPLIT_W-1:0] ratio_q;
  logic        [  SPLIT_W-1:0] split_q;
  logic        [   HIGH_W-1:0] high_base_q;
  logic        [  DELAY_W-1:0] low_first_q;
  logic        [ROW_IDX_W-1:0] low_base_q;
  logic        [  DELAY_W-1:0] high_first_q;
  logic        [  SPLIT_W-1:0] acc0_q;
  logic        [  SPLIT_W-1:0] acc1_q;
  logic signed [    OFF_W-1:0] low_off_q;
  logic signed [    OFF_W-1:0] high_pos_q;
  logic        [  DELAY_W-1:0] delay_q;
  logic        [ROW_IDX_W-1:0] out_q;
  logic        [    DELAY_W:0] remain_q;
  logic                        op_valid_q;
  off_op_t                     op_q;

  logic                        issue;
  logic                        sub_end;
  logic                        iter_end;
  logic        [    SUB_W-1:0] sub_last;
  logic        [  DELAY_W-1:0] low_delay0;
  logic        [  DELAY_W-1:0] low_delay1;
  off_op_t                     op_next;

  // Walk the sub-bands and rows
  assign sub_last = SUB_W'((NUM_CHANNELS >> iter_q) - 1);
  assign sub_end = remain_q <= (DELAY_W + 1)'(LANES);
  assign iter_end = sub_end && (sub_q == sub_last);
  assign issue = (state_q == SEQ_RUN) && (!op_valid_q || op_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (clear) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE:  if (start_valid) state_q <= SEQ_INDEX;
        SEQ_INDEX: state_q <= SEQ_READ;
        SEQ_READ:  state_q <= SEQ_INIT;
        SEQ_INIT:  state_q <= SEQ_RUN;
        SEQ_RUN: begin
          if (issue && iter_end && (iter_q == ITER_LAST)) begin
            state_q <= SEQ_IDLE;
          end else if (issue && sub_end) begin
            state_q <= SEQ_INDEX;
          end
        end
        default:   state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Keep the block and the position. The half starts at 1 so that the
  // first block loads into half 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b1;
    end else if (clear) begin
      half_q <= 1'b1;
    end else if (state_q == SEQ_IDLE && start_valid) begin
      half_q <= start_half;
    end else if (issue && iter_end && (iter_q != ITER_LAST)) begin
      half_q <= !half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEQ_IDLE && start_valid) begin
      ctx_q  <= start_ctx;
      pass_q <= start_pass;
      iter_q <= ITER_W'(ONCHIP_LAST[start_pass] + 1);
      sub_q  <= '0;
    end else if (issue && iter_end) begin
      iter_q <= iter_q + 1'b1;
      sub_q  <= '0;
    end else if (issue && sub_end) begin
      sub_q <= sub_q + 1'b1;
    end
  end

  // Look up the sub-band of the output and its two halves
  always_ff @(posedge clk) begin
    if (state_q == SEQ_INDEX) begin
      sub_out_q <= SUB_W'(SUB_BASE[pass_q][iter_q]) + sub_q;
      sub_low_q <= SUB_W'(SUB_BASE[pass_q][iter_q-1]) + (sub_q << 1);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEQ_READ) begin
      first_q <= DELAY_W'(SUB_ROW_FIRST[sub_out_q]);
      count_q <= (DELAY_W + 1)'(SUB_ROW_COUNT[sub_out_q]);
      out_base_q <= ROW_IDX_W'(SUB_ROW_BASE[sub_out_q]);
      ratio_q <= SPLIT_W'(SUB_SPLIT_RATIO[sub_out_q]);
      split_q <= SPLIT_W'(SUB_SPLIT_START[sub_out_q]);
      high_base_q <= HIGH_W'(SUB_HIGH_BASE[sub_out_q]);
      low_first_q <= DELAY_W'(SUB_ROW_FIRST[sub_low_q]);
      low_base_q <= ROW_IDX_W'(SUB_ROW_BASE[sub_low_q]);
      high_first_q <= DELAY_W'(SUB_ROW_FIRST[sub_low_q+1'b1]);
    end
  end

  // Step the split accumulators, two rows a cycle
  always_ff @(posedge clk) begin
    if (state_q == SEQ_INIT) begin
      acc0_q <= split_q;
      acc1_q <= split_q + ratio_q;
      low_off_q <= $signed(OFF_W'(low_base_q)) - $signed(OFF_W'(low_first_q));
      high_pos_q <= $signed(
          OFF_W'(high_base_q)
      ) - $signed(
          OFF_W'(high_first_q)
      ) + $signed(
          OFF_W'(first_q)
      );
      delay_q <= first_q;
      out_q <= out_base_q;
      remain_q <= count_q;
    end else if (issue) begin
      acc0_q <= acc0_q + (ratio_q << 1);
      acc1_q <= acc1_q + (ratio_q << 1);
      high_pos_q <= high_pos_q + OFF_W'(LANES);
      delay_q <= delay_q + DELAY_W'(LANES);
      out_q <= out_q + ROW_IDX_W'(LANES);
      remain_q <= remain_q - (DELAY_W + 1)'(LANES);
    end
  end

  // Form the operation
  assign low_delay0 = DELAY_W'(acc0_q >> SPLIT_FRAC_W);
  assign low_delay1 = DELAY_W'(acc1_q >> SPLIT_FRAC_W);

  always_comb begin
    op_next.ctx = ctx_q;
    op_next.pass = pass_q;
    op_next.iter = iter_q;
    op_next.half = half_q;
    op_next.report = iter_q == ITER_LAST;
    op_next.out_high = (iter_q != ITER_LAST) && sub_q[0];
    op_next.iter_end = iter_end;
    op_next.block_end = iter_end && (iter_q == ITER_LAST);
    op_next.lane[0].valid = 1'b1;
    op_next.lane[0].low = ROW_IDX_W'(low_off_q + $signed(OFF_W'(low_delay0)));
    op_next.lane[0].high = HIGH_W'(high_pos_q - $signed(OFF_W'(low_delay0)));
    op_next.lane[0].lag = low_delay0;
    op_next.lane[0].out = out_q;
    op_next.lane[0].delay = delay_q;
    op_next.lane[1].valid = remain_q >= (DELAY_W + 1)'(LANES);
    op_next.lane[1].low = ROW_IDX_W'(low_off_q + $signed(OFF_W'(low_delay1)));
    op_next.lane[1].high = HIGH_W'(high_pos_q + OFF_W'(1) - $signed(OFF_W'(low_delay1)));
    op_next.lane[1].lag = low_delay1;
    op_next.lane[1].out = out_q + 1'b1;
    op_next.lane[1].delay = delay_q + 1'b1;
  end

  // Hold the operation until the lanes take it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (clear) begin
      op_valid_q <= 1'b0;
    end else if (issue || op_ready) begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_q <= op_next;
    end
  end

  assign start_ready = state_q == SEQ_IDLE;
  assign last_iter = (state_q != SEQ_IDLE) && (iter_q == ITER_LAST);
  assign read_half = half_q;
  assign op_valid = op_valid_q;
  assign op = op_q;

endmodule
