// FDMT 64-lane adder datapath

module mfrb_fdmt_on_lanes
  import mfrb_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               ctrl_all_clear,
  input  logic                               seq_lan_start,
  input  logic                               seq_lan_lead_valid_s1,
  input  pair_t                              seq_lan_lead_pair_s1,
  input  logic                               seq_lan_valid_s1,
  input  pair_t                              seq_lan_pair_s1,
  output buf_rd_t [BUF_PORTS-1:0]            lan_buf_rd,
  input  row_t    [BUF_PORTS-1:0]            buf_lan_rdata,
  input  row_t    [          1:0]            hist_lan_field_s6,
  input  logic    [          1:0][LAG_W-1:0] hist_lan_lag_s6,
  output row_t    [          1:0]            lan_hist_row_s6,
  output buf_wr_t [BUF_PORTS-1:0]            lan_buf_wr,
  output logic    [          1:0][POS_W-1:0] lan_out_written,
  output logic                               lan_seq_busy
);

  localparam int unsigned LAST_STAGE = 9;
  localparam int unsigned LOW_GROUP = 0;
  localparam int unsigned HIGH_GROUP = 1;

  // The buffer read data is taken in lane stage 4. The read is issued early
  // enough for that from the pair that the history has not yet delayed, whose
  // stage 1 is HIST_LEAD stages ahead of the lanes' own stage 1.
  localparam int unsigned DATA_STAGE = 4;
  localparam int unsigned ADDR_STAGE = HIST_LEAD + DATA_STAGE - BUF_READ_LATENCY - 1;

  // Stream positions that the buffer reads need
  typedef struct packed {
    logic [POS_W-1:0] low_pos;
    logic [POS_W-1:0] high_pos;
    logic [1:0]       low_new;
    logic [1:0]       high_new;
  } stream_t;

  // High operand with its history and lag window
  typedef struct packed {
    row_t             row;
    row_t             field;
    logic [LAG_W-1:0] lag;
  } high_t;

  // Operands of one output row
  typedef struct packed {
    row_t             low;
    high_t            high;
    logic [LAG_W-1:0] d_lo;
  } operand_t;

  logic     [ LAST_STAGE:2]            stage_valid_q;
  pair_t                               pair_q        [LAST_STAGE+1];

  stream_t                             lead_stream;
  logic     [ ADDR_STAGE:2]            lead_valid_q;
  stream_t                             lead_stream_q [2:ADDR_STAGE];
  logic                                lead_unused;
  buf_rd_t  [BUF_PORTS-1:0]            read_q;
  row_t     [          1:0]            low_new_q;
  row_t     [          1:0]            high_new_q;
  row_t     [          1:0]            low_new_s6_q;
  row_t     [          1:0]            high_new_s6_q;

  row_t                                low_cache_q;
  high_t                               high_cache_q;
  high_t    [          1:0]            high_new;
  operand_t [          1:0]            operand_q;

  row_t     [          1:0]            low_s8_q;
  row_t     [          1:0]            shifted_s8_q;
  row_t     [          1:0]            sum_q;
  logic     [          1:0][POS_W-1:0] written_q;

  // Follow each pair down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LAST_STAGE-1:2], seq_lan_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_lan_valid_s1) begin
      pair_q[2] <= seq_lan_pair_s1;
    end
  end

  for (genvar stage = 3; stage <= LAST_STAGE; stage++) begin : g_pair
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        pair_q[stage] <= pair_q[stage-1];
      end
    end
  end

  // Carry the stream positions of the early pair to the read stage
  if (ADDR_STAGE < 3) begin : g_lead_check
    $error("mfrb_fdmt_on_lanes: the history lead is too short for the buffer read latency");
  end

  assign lead_stream.low_pos = seq_lan_lead_pair_s1.low_pos;
  assign lead_stream.high_pos = seq_lan_lead_pair_s1.high_pos;
  assign lead_stream.low_new = seq_lan_lead_pair_s1.low_new;
  assign lead_stream.high_new = seq_lan_lead_pair_s1.high_new;
  assign lead_unused = ^{seq_lan_lead_pair_s1.out_valid, seq_lan_lead_pair_s1.d_lo,
                        seq_lan_lead_pair_s1.low_sel, seq_lan_lead_pair_s1.high_sel,
                        seq_lan_lead_pair_s1.hist_entry, seq_lan_lead_pair_s1.wr_group,
                        seq_lan_lead_pair_s1.wr_pos};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      lead_valid_q <= '0;
    end else begin
      lead_valid_q <= {lead_valid_q[ADDR_STAGE-1:2], seq_lan_lead_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_lan_lead_valid_s1) begin
      lead_stream_q[2] <= lead_stream;
    end
  end

  for (genvar stage = 3; stage <= ADDR_STAGE; stage++) begin : g_lead
    always_ff @(posedge clk) begin
      if (lead_valid_q[stage-1]) begin
        lead_stream_q[stage] <= lead_stream_q[stage-1];
      end
    end
  end

  // Address the next two rows of each stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (ctrl_all_clear) begin
      read_q <= '0;
    end else begin
      for (int group = 0; group < 2; group++) begin
        logic [POS_W-1:0] pos;
        logic [      1:0] count;

        pos = (group == LOW_GROUP) ? lead_stream_q[ADDR_STAGE].low_pos :
            lead_stream_q[ADDR_STAGE].high_pos;
        count = (group == LOW_GROUP) ? lead_stream_q[ADDR_STAGE].low_new :
            lead_stream_q[ADDR_STAGE].high_new;
        for (int k = 0; k < 2; k++) begin
          logic [POS_W-1:0] row_pos;

          row_pos = pos + POS_W'(k);
          read_q[buf_port(
              group, 32'(row_pos[0])
          )].re <= lead_valid_q[ADDR_STAGE] && (32'(count) > k);
          read_q[buf_port(group, 32'(row_pos[0]))].addr <= BUF_ADDR_W'(row_pos >> 1);
        end
      end
    end
  end

  assign lan_buf_rd = read_q;

  // Put the two rows of each stream in order
  always_ff @(posedge clk) begin
    if (stage_valid_q[DATA_STAGE]) begin
      for (int k = 0; k < 2; k++) begin
        logic low_bank;
        logic high_bank;

        low_bank  = pair_q[DATA_STAGE].low_pos[0] ^ 1'(k);
        high_bank = pair_q[DATA_STAGE].high_pos[0] ^ 1'(k);
        low_new_q[k]  <= buf_lan_rdata[buf_port(LOW_GROUP, 32'(low_bank))];
        high_new_q[k] <= buf_lan_rdata[buf_port(HIGH_GROUP, 32'(high_bank))];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      low_new_s6_q  <= low_new_q;
      high_new_s6_q <= high_new_q;
    end
  end

  assign lan_hist_row_s6 = high_new_s6_q;

  // Choose each output row's operands and keep the last rows for the next pair
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      high_new[k].row   = high_new_s6_q[k];
      high_new[k].field = hist_lan_field_s6[k];
      high_new[k].lag   = hist_lan_lag_s6[k];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[6]) begin
      for (int k = 0; k < 2; k++) begin
        case (row_sel_e'(pair_q[6].low_sel[k]))
          SEL_NEW0: operand_q[k].low <= low_new_s6_q[0];
          SEL_NEW1: operand_q[k].low <= low_new_s6_q[1];
          default:  operand_q[k].low <= low_cache_q;
        endcase
        case (row_sel_e'(pair_q[6].high_sel[k]))
          SEL_NEW0: operand_q[k].high <= high_new[0];
          SEL_NEW1: operand_q[k].high <= high_new[1];
          default:  operand_q[k].high <= high_cache_q;
        endcase
        operand_q[k].d_lo <= pair_q[6].d_lo[k];
      end
      case (pair_q[6].low_new)
        2'd1: low_cache_q <= low_new_s6_q[0];
        2'd2: low_cache_q <= low_new_s6_q[1];
        default: ;
      endcase
      case (pair_q[6].high_new)
        2'd1: high_cache_q <= high_new[0];
        2'd2: high_cache_q <= high_new[1];
        default: ;
      endcase
    end
  end

  // Align the high row by d_lo, taking the samples before the block from history
  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      for (int k = 0; k < 2; k++) begin
        logic [LAG_W-1:0] field_shift;

        field_shift = operand_q[k].high.lag - operand_q[k].d_lo;
        low_s8_q[k] <= operand_q[k].low;
        for (int t = 0; t < BLOCK_LEN; t++) begin
          if (t < 32'(operand_q[k].d_lo)) begin
            shifted_s8_q[k][t] <= operand_q[k].high.field[t+32'(field_shift)];
          end else begin
            shifted_s8_q[k][t] <= operand_q[k].high.row[t-32'(operand_q[k].d_lo)];
          end
        end
      end
    end
  end

  // Add low and high halves
  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      for (int k = 0; k < 2; k++) begin
        for (int t = 0; t < BLOCK_LEN; t++) begin
          sum_q[k][t] <= low_s8_q[k][t] + shifted_s8_q[k][t];
        end
      end
    end
  end

  // Store both rows in their sub-band parity
  always_comb begin
    lan_buf_wr = '0;
    for (int k = 0; k < 2; k++) begin
      logic        [POS_W-1:0] pos;
      int unsigned             port;

      pos  = pair_q[LAST_STAGE].wr_pos[k];
      port = buf_port(32'(pair_q[LAST_STAGE].wr_group[k]), 32'(pos[0]));
      if (stage_valid_q[LAST_STAGE] && pair_q[LAST_STAGE].out_valid[k]) begin
        lan_buf_wr[port].we   = 1'b1;
        lan_buf_wr[port].addr = BUF_ADDR_W'(pos >> 1);
        lan_buf_wr[port].data = sum_q[k];
      end
    end
  end

  // Count the rows written to each parity for the output reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ctrl_all_clear || seq_lan_start) begin
      written_q <= '0;
    end else if (stage_valid_q[LAST_STAGE]) begin
      for (int group = 0; group < 2; group++) begin
        written_q[group] <= written_q[group] +
            POS_W'(pair_q[LAST_STAGE].out_valid[0] && (pair_q[LAST_STAGE].wr_group[0] == 1'(group))) +
            POS_W'(pair_q[LAST_STAGE].out_valid[1] && (pair_q[LAST_STAGE].wr_group[1] == 1'(group)));
      end
    end
  end

  assign lan_out_written = written_q;
  assign lan_seq_busy = (stage_valid_q != '0) || (lead_valid_q != '0);

endmodule
