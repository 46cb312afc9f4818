// FDMT on-chip iteration sequencer

module mfrb_fdmt_on_iter
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   ctrl_all_clear,
  input  logic                   inb_seq_valid,
  input  fdmt_blk_t              inb_seq_blk,
  output logic                   seq_inb_take,
  output logic                   seq_inb_release,
  output logic                   seq_ini_start,
  output logic      [PASS_W-1:0] seq_ini_pass,
  input  logic                   ini_seq_busy,
  output logic                   seq_lan_start,
  output logic                   seq_lan_valid_s1,
  output pair_t                  seq_lan_pair_s1,
  input  logic                   lan_seq_busy,
  input  logic                   hist_lan_busy,
  output logic      [BEAM_W-1:0] seq_hist_beam,
  output logic                   seq_hist_use,
  output logic                   seq_buf_wr_half,
  output logic                   seq_buf_rd_half,
  output logic                   seq_out_start,
  output fdmt_blk_t              seq_out_blk,
  output logic                   seq_out_complete,
  input  logic                   out_seq_busy,
  output logic      [       3:0] seq_ctrl_iteration,
  output logic                   seq_ctrl_busy
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_INIT,
    SEQ_WAIT,
    SEQ_ISSUE,
    SEQ_DRAIN
  } seq_state_e;

  localparam int unsigned ITER_W = $clog2(NUM_ITERATIONS + 1);

  seq_state_e                                 state_q;
  fdmt_blk_t                                  blk_q;
  logic       [   ITER_W-1:0]                 iter_q;
  logic       [   ITER_W-1:0]                 iter_last;
  logic                                       wr_half_q;
  logic                                       out_half_q;
  logic                                       use_hist_q;
  logic       [NUM_BEAMS-1:0][NUM_PASSES-1:0] hist_valid_q;

  logic                                       block_start;
  logic                                       iter_start;
  logic                                       iter_issued;
  logic                                       drain_done;

  logic                                       subq_valid;
  sub_rec_t                                   subq_rec;
  logic                                       subq_pop;
  logic                                       subq_done;
  logic       [SUB_IDX_W-1:0]                 subq_base;
  logic       [SUB_IDX_W-1:0]                 subq_entries;

  logic                                       cur_valid_q;
  logic       [  COUNT_W-1:0]                 cur_left_q;
  logic                                       cur_first_q;
  logic                                       cur_group_q;
  logic       [  SPLIT_W-1:0]                 cur_split_q;
  logic       [  SPLIT_W-1:0]                 cur_split_next_q;
  logic       [  SPLIT_W-1:0]                 cur_ratio_twice_q;
  logic       [    DLO_W-1:0]                 cur_dlo_q;
  logic       [    POS_W-1:0]                 low_pos_q;
  logic       [    POS_W-1:0]                 high_pos_q;
  logic       [          1:0][HIST_IDX_W-1:0] hist_entry_q;
  logic       [          1:0][     POS_W-1:0] wr_pos_q;

  logic                                       issue;
  logic       [          1:0]                 row_valid;
  logic       [          1:0]                 row_first;
  logic       [          1:0]                 row_group;
  logic       [          1:0][     DLO_W-1:0] row_dlo;
  logic       [          1:0]                 low_adv;
  logic       [          1:0]                 high_adv;
  pair_t                                      pair;
  logic                                       take_next_full;
  logic                                       take_next_split;

  logic                                       pair_valid_q;
  logic                                       rec_unused;
  pair_t                                      pair_q;

  assign iter_last   = ITER_W'(ONCHIP_LAST[blk_q.pass]);

  // Sequence the iterations of one block
  assign block_start = (state_q == SEQ_IDLE) && inb_seq_valid;
  assign iter_start  = (state_q == SEQ_WAIT) && !out_seq_busy;
  assign iter_issued = (state_q == SEQ_ISSUE) && !cur_valid_q && subq_done;
  assign drain_done  = (state_q == SEQ_DRAIN) && !lan_seq_busy && !hist_lan_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      iter_q <= '0;
      wr_half_q <= 1'b0;
      out_half_q <= 1'b1;
      use_hist_q <= 1'b0;
      hist_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      state_q <= SEQ_IDLE;
      iter_q <= '0;
      wr_half_q <= 1'b0;
      out_half_q <= 1'b1;
      use_hist_q <= 1'b0;
      hist_valid_q <= '0;
    end else begin
      case (state_q)
        SEQ_IDLE: begin
          if (block_start) begin
            state_q <= SEQ_INIT;
            iter_q <= '0;
            wr_half_q <= !out_half_q;
            use_hist_q <= hist_valid_q[inb_seq_blk.beam][inb_seq_blk.pass] && !inb_seq_blk.first;
          end
        end
        SEQ_INIT: begin
          if (!ini_seq_busy) begin
            state_q <= SEQ_WAIT;
            iter_q <= ITER_W'(1);
            wr_half_q <= !wr_half_q;
          end
        end
        SEQ_WAIT: begin
          if (iter_start) begin
            state_q <= SEQ_ISSUE;
            if (iter_q == iter_last) begin
              out_half_q <= wr_half_q;
            end
          end
        end
        SEQ_ISSUE: begin
          if (iter_issued) begin
            state_q <= SEQ_DRAIN;
          end
        end
        SEQ_DRAIN: begin
          if (drain_done) begin
            if (iter_q == iter_last) begin
              state_q <= SEQ_IDLE;
              hist_valid_q[blk_q.beam][blk_q.pass] <= 1'b1;
            end else begin
              state_q <= SEQ_WAIT;
              iter_q <= iter_q + 1'b1;
              wr_half_q <= !wr_half_q;
            end
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      blk_q <= inb_seq_blk;
    end
  end

  assign seq_inb_take = block_start;
  assign seq_inb_release = (state_q == SEQ_INIT) && !ini_seq_busy;
  assign seq_ini_start = block_start;
  assign seq_ini_pass = inb_seq_blk.pass;

  assign seq_lan_start = iter_start;
  assign seq_out_start = iter_start && (iter_q == iter_last);
  assign seq_out_blk = blk_q;
  assign seq_out_complete = drain_done && (iter_q == iter_last);

  assign seq_hist_beam = blk_q.beam;
  assign seq_hist_use = use_hist_q;
  assign seq_buf_wr_half = wr_half_q;
  assign seq_buf_rd_half = ((state_q == SEQ_IDLE) || (state_q == SEQ_INIT)) ? !out_half_q : !wr_half_q;

  assign seq_ctrl_iteration = 4'(iter_q);
  assign seq_ctrl_busy = state_q != SEQ_IDLE;

  // Walk the sub-bands of the iteration
  assign subq_base = SUB_IDX_W'(SUB_BASE[blk_q.pass][iter_q]);
  assign subq_entries = SUB_IDX_W'(NUM_CHANNELS >> iter_q);

  mfrb_fdmt_on_subq #(
    .STEP(1)
  ) u_subq (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_clear  (ctrl_all_clear),
    .seq_subq_start  (iter_start),
    .seq_subq_base   (subq_base),
    .seq_subq_entries(subq_entries),
    .subq_seq_valid  (subq_valid),
    .subq_seq_rec    (subq_rec),
    .seq_subq_pop    (subq_pop),
    .subq_seq_done   (subq_done)
  );

  assign rec_unused = ^{subq_rec.first, subq_rec.count_odd, subq_rec.first_odd, subq_rec.ratio,
                       subq_rec.ordinal[SUB_IDX_W-1:1]};

  // Form two output rows per cycle, the second one possibly from the next sub-band
  assign issue = (state_q == SEQ_ISSUE) && cur_valid_q;

  always_comb begin
    row_valid[0] = cur_valid_q;
    row_first[0] = cur_first_q;
    row_group[0] = cur_group_q;
    row_dlo[0]   = cur_split_q[SPLIT_W-1:SPLIT_FRAC_W];
    if (cur_left_q >= COUNT_W'(2)) begin
      row_valid[1] = cur_valid_q;
      row_first[1] = 1'b0;
      row_group[1] = cur_group_q;
      row_dlo[1]   = cur_split_next_q[SPLIT_W-1:SPLIT_FRAC_W];
    end else begin
      row_valid[1] = cur_valid_q && subq_valid;
      row_first[1] = 1'b1;
      row_group[1] = subq_rec.ordinal[0];
      row_dlo[1]   = subq_rec.split_start[SPLIT_W-1:SPLIT_FRAC_W];
    end

    // A first row starts both streams, any other row steps one of them
    low_adv[0] = row_first[0] || (row_dlo[0] != cur_dlo_q);
    high_adv[0] = row_first[0] || (row_dlo[0] == cur_dlo_q);
    low_adv[1] = row_valid[1] && (row_first[1] || (row_dlo[1] != row_dlo[0]));
    high_adv[1] = row_valid[1] && (row_first[1] || (row_dlo[1] == row_dlo[0]));

    pair.out_valid = row_valid;
    pair.d_lo[0] = LAG_W'(row_dlo[0]);
    pair.d_lo[1] = LAG_W'(row_dlo[1]);
    pair.low_sel[0] = low_adv[0] ? SEL_NEW0 : SEL_CACHE;
    pair.high_sel[0] = high_adv[0] ? SEL_NEW0 : SEL_CACHE;
    pair.low_sel[1] = low_adv[1] ? (low_adv[0] ? SEL_NEW1 : SEL_NEW0) : pair.low_sel[0];
    pair.high_sel[1] = high_adv[1] ? (high_adv[0] ? SEL_NEW1 : SEL_NEW0) : pair.high_sel[0];
    pair.low_new = 2'(low_adv[0]) + 2'(low_adv[1]);
    pair.high_new = 2'(high_adv[0]) + 2'(high_adv[1]);
    pair.low_pos = low_pos_q;
    pair.high_pos = high_pos_q;
    pair.hist_entry = hist_entry_q;
    pair.wr_group = row_group;
    pair.wr_pos[0] = wr_pos_q[row_group[0]];
    pair.wr_pos[1] = wr_pos_q[row_group[1]] + POS_W'(row_group[1] == row_group[0]);
  end

  assign take_next_full = (state_q == SEQ_ISSUE) && subq_valid &&
                          (!cur_valid_q || (cur_left_q == COUNT_W'(2)));
  assign take_next_split = issue && subq_valid && (cur_left_q == COUNT_W'(1));
  assign subq_pop = take_next_full || take_next_split;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_left_q <= '0;
      cur_first_q <= 1'b0;
      cur_group_q <= 1'b0;
      cur_dlo_q <= '0;
      low_pos_q <= '0;
      high_pos_q <= '0;
      hist_entry_q <= '0;
      wr_pos_q <= '0;
    end else if (ctrl_all_clear) begin
      cur_valid_q <= 1'b0;
      cur_left_q <= '0;
      cur_first_q <= 1'b0;
      cur_group_q <= 1'b0;
      cur_dlo_q <= '0;
      low_pos_q <= '0;
      high_pos_q <= '0;
      hist_entry_q <= '0;
      wr_pos_q <= '0;
    end else if (iter_start) begin
      cur_valid_q <= 1'b0;
      low_pos_q <= '0;
      high_pos_q <= '0;
      hist_entry_q[0] <= HIST_IDX_W'(HIGH_BASE[blk_q.pass][iter_q]);
      hist_entry_q[1] <= HIST_IDX_W'(HIGH_BASE[blk_q.pass][iter_q] + 1);
      wr_pos_q <= '0;
    end else begin
      if (issue) begin
        low_pos_q <= low_pos_q + POS_W'(pair.low_new);
        high_pos_q <= high_pos_q + POS_W'(pair.high_new);
        hist_entry_q[0] <= hist_entry_q[0] + HIST_IDX_W'(pair.high_new);
        hist_entry_q[1] <= hist_entry_q[1] + HIST_IDX_W'(pair.high_new);
        for (int group = 0; group < 2; group++) begin
          wr_pos_q[group] <= wr_pos_q[group] + POS_W'(row_group[0] == 1'(group)) +
              POS_W'(row_valid[1] && (row_group[1] == 1'(group)));
        end
        cur_dlo_q <= row_valid[1] ? row_dlo[1] : row_dlo[0];
      end
      if (take_next_full) begin
        cur_valid_q <= 1'b1;
        cur_left_q <= subq_rec.count;
        cur_first_q <= 1'b1;
        cur_group_q <= subq_rec.ordinal[0];
        cur_split_q <= subq_rec.split_start;
        cur_split_next_q <= subq_rec.split_second;
        cur_ratio_twice_q <= subq_rec.ratio_twice;
      end else if (take_next_split) begin
        cur_valid_q <= subq_rec.count != COUNT_W'(1);
        cur_left_q <= subq_rec.count - 1'b1;
        cur_first_q <= 1'b0;
        cur_group_q <= subq_rec.ordinal[0];
        cur_split_q <= subq_rec.split_second;
        cur_split_next_q <= subq_rec.split_third;
        cur_ratio_twice_q <= subq_rec.ratio_twice;
      end else if (issue) begin
        if (cur_left_q <= COUNT_W'(2)) begin
          cur_valid_q <= 1'b0;
        end
        cur_left_q <= cur_left_q - COUNT_W'(2);
        cur_first_q <= 1'b0;
        cur_split_q <= cur_split_q + cur_ratio_twice_q;
        cur_split_next_q <= cur_split_next_q + cur_ratio_twice_q;
      end
    end
  end

  // Register the pair for the datapath
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pair_q <= pair;
    end
  end

  assign seq_lan_valid_s1 = pair_valid_q;
  assign seq_lan_pair_s1  = pair_q;

endmodule
