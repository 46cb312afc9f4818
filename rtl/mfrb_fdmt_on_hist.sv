// FDMT on-chip history

module mfrb_fdmt_on_hist
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               ctrl_all_clear,
  input  logic  [     BEAM_W-1:0]            seq_hist_beam,
  input  logic                               seq_hist_use,
  input  logic                               seq_hist_valid_s1,
  input  pair_t                              seq_hist_pair_s1,
  output logic                               hist_lan_valid_s1,
  output pair_t                              hist_lan_pair_s1,
  output row_t  [            1:0]            hist_lan_field_s6,
  output logic  [            1:0][LAG_W-1:0] hist_lan_lag_s6,
  input  row_t  [            1:0]            lan_hist_row_s6,
  output logic                               hist_rd_fire,
  output logic  [HIST_ADDR_W-1:0]            hist_rd_addr,
  output logic  [    HIST_RW_W:0]            hist_rd_words,
  output logic                               hist_wr_fire,
  output logic  [HIST_ADDR_W-1:0]            hist_wr_addr,
  output logic  [    HIST_RW_W:0]            hist_wr_words,
  output logic                               hist_lan_busy
);

  // Stage numbers count from the sequencer's stage 1. The lanes run
  // HIST_LEAD stages behind, so their stage 6 is stage 12 here.
  localparam int unsigned LANE_STAGE = HIST_LEAD + 1;
  localparam int unsigned READ_STAGE = 3;
  localparam int unsigned WINDOW_STAGE = 9;
  localparam int unsigned UNPACK_STAGE = 11;
  localparam int unsigned TAIL_STAGE = 12;
  localparam int unsigned MERGE_STAGE = 15;
  localparam int unsigned LAST_STAGE = 16;
  localparam int unsigned OFFSET_W = $clog2(HIST_BEAM_WORDS + 1);
  localparam int unsigned FIELD_BITS = HIST_FIELD_WORDS * HIST_WORD_W;
  localparam int unsigned OCTETS = HIST_COLS / 8;
  localparam int unsigned SHIFT_WORDS = HIST_FIELD_WORDS + 7;
  localparam int unsigned START_W = $clog2(HIST_LINE_WORDS + HIST_FIELD_WORDS + 1);
  localparam int unsigned INDEX_W = START_W + 1;
  localparam int unsigned END_W = $clog2(HIST_LINE_WORDS + HIST_PAIR_WORDS + 1);

  typedef logic [SHIFT_WORDS-1:0][HIST_WORD_W-1:0] shift_t;
  typedef logic [HIST_SPAN_WORDS-1:0][HIST_WORD_W-1:0] window_t;

  // Fields of the new high rows of one pair
  typedef struct packed {
    logic [1:0]                   count;
    logic [HIST_ADDR_W-1:0]       addr;
    logic [HIST_RW_W:0]           total;
    logic [HIST_SPAN_W-1:0]       lines;
    logic [1:0][HIST_RW_W-1:0]    words;
    logic [1:0][HIST_WIDTH_W-1:0] width;
    logic [1:0][LAG_W-1:0]        lag;
  } meta_t;

  // Old contents of the first and last line of a pair
  typedef struct packed {
    hist_line_t head;
    hist_line_t tail;
  } old_t;

  logic       [              LAST_STAGE:2]                  stage_valid_q;
  meta_t                                                    meta_q        [LAST_STAGE+1];
  logic       [              OFFSET_W-1:0]                  offset_s2_q;
  logic       [              LANE_STAGE:2]                  lead_valid_q;
  pair_t                                                    lead_pair_q   [LANE_STAGE+1];
  logic                                                     pair_unused;
  logic       [             NUM_BEAMS-1:0][HIST_ADDR_W-1:0] beam_base;

  logic       [           HIST_LINE_W-1:0]                  read_line;
  logic       [             HIST_COLS-1:0]                  col_read;
  logic       [             HIST_COLS-1:0]                  col_write;
  logic       [             HIST_COLS-1:0][ HIST_ROW_W-1:0] col_row;
  hist_line_t [             HIST_COLS-1:0]                  col_wdata;
  hist_line_t [             HIST_COLS-1:0]                  col_rdata;
  logic                                                     col_write_q;

  hist_line_t [       HIST_SPAN_LINES-1:0][     OCTETS-1:0] octet_q;
  window_t                                                  window_q;
  old_t       [MERGE_STAGE:WINDOW_STAGE+1]                  old_q;
  shift_t     [                       1:0]                  coarse_q;
  field_t     [                       1:0]                  field_q;
  row_t       [                       1:0]                  unpack_q;

  row_t       [                       1:0]                  tail_q;
  field_t     [                       1:0]                  pack_q;
  shift_t     [                       1:0]                  fine_q;
  logic       [                       1:0][SHIFT_WORDS-1:0] fine_mask_q;
  window_t                                                  merged;
  logic                                                     carry_hit;
  logic       [                 END_W-1:0]                  merge_end;
  logic                                                     carry_valid_q;
  logic       [           HIST_LINE_W-1:0]                  carry_line_q;
  hist_line_t                                               carry_q;
  logic                                                     flush;
  logic                                                     write_valid_q;
  logic       [           HIST_LINE_W-1:0]                  write_line_q;
  logic       [           HIST_SPAN_W-1:0]                  write_count_q;
  window_t                                                  write_data_q;
  logic       [           HIST_LINE_W-1:0]                  write_line;
  logic       [           HIST_SPAN_W-1:0]                  write_count;
  window_t                                                  write_data;

  // First word of a pair's row in its window
  function automatic logic [START_W-1:0] row_start(
      logic [HIST_OFFSET_W-1:0] offset, logic [HIST_RW_W-1:0] first_words, int unsigned row);
    return START_W'(offset) + ((row == 1) ? START_W'(first_words) : '0);
  endfunction

  // Base word of every beam
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam_base
    assign beam_base[beam] = HIST_ADDR_W'(beam * HIST_BEAM_WORDS);
  end

  assign pair_unused = ^{seq_hist_pair_s1.out_valid, seq_hist_pair_s1.d_lo, seq_hist_pair_s1.low_sel,
                        seq_hist_pair_s1.high_sel, seq_hist_pair_s1.low_new, seq_hist_pair_s1.low_pos,
                        seq_hist_pair_s1.high_pos, seq_hist_pair_s1.wr_group, seq_hist_pair_s1.wr_pos};

  // Delay every pair to the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      lead_valid_q <= '0;
    end else begin
      lead_valid_q <= {lead_valid_q[LANE_STAGE-1:2], seq_hist_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_hist_valid_s1) begin
      lead_pair_q[2] <= seq_hist_pair_s1;
    end
  end

  for (genvar stage = 3; stage <= LANE_STAGE; stage++) begin : g_lead
    always_ff @(posedge clk) begin
      if (lead_valid_q[stage-1]) begin
        lead_pair_q[stage] <= lead_pair_q[stage-1];
      end
    end
  end

  assign hist_lan_valid_s1 = lead_valid_q[LANE_STAGE];
  assign hist_lan_pair_s1  = lead_pair_q[LANE_STAGE];

  // Track the pairs that move history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {
        stage_valid_q[LAST_STAGE-1:2], seq_hist_valid_s1 && (seq_hist_pair_s1.high_new != '0)
      };
    end
  end

  // Look up the two rows that follow
  always_ff @(posedge clk) begin
    if (seq_hist_valid_s1) begin
      meta_q[2].count <= seq_hist_pair_s1.high_new;
      meta_q[2].addr <= '0;
      meta_q[2].total <= '0;
      meta_q[2].lines <= '0;
      offset_s2_q <= OFFSET_W'(HIST_OFFSET[seq_hist_pair_s1.hist_entry[0]]);
      for (int k = 0; k < 2; k++) begin
        logic [HIST_IDX_W-1:0] entry;

        entry = seq_hist_pair_s1.hist_entry[k];
        meta_q[2].words[k] <= HIST_RW_W'(HIST_ROW_WORDS[entry]);
        meta_q[2].width[k] <= HIST_WIDTH_W'(HIST_WIDTH[entry]);
        meta_q[2].lag[k]   <= LAG_W'(HIST_LAG_MAX[entry]);
      end
    end
  end

  // Add the beam base and size the pair's window
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      logic [HIST_ADDR_W-1:0] addr;
      logic [    HIST_RW_W:0] total;
      logic [      END_W-1:0] last;

      addr = beam_base[seq_hist_beam] + HIST_ADDR_W'(offset_s2_q);
      total = (HIST_RW_W + 1)'(meta_q[2].words[0]) +
          ((meta_q[2].count == 2'd2) ? (HIST_RW_W + 1)'(meta_q[2].words[1]) : '0);
      last = END_W'(addr[HIST_OFFSET_W-1:0]) + END_W'(total) + END_W'(HIST_LINE_WORDS - 1);
      meta_q[3] <= meta_q[2];
      meta_q[3].addr <= addr;
      meta_q[3].total <= total;
      meta_q[3].lines <= (total == '0) ? '0 : HIST_SPAN_W'(last >> HIST_OFFSET_W);
    end
  end

  for (genvar stage = 4; stage <= LAST_STAGE; stage++) begin : g_meta
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  assign hist_rd_fire = stage_valid_q[READ_STAGE] && seq_hist_use;
  assign hist_rd_addr = meta_q[READ_STAGE].addr;
  assign hist_rd_words = meta_q[READ_STAGE].total;

  // Read every line of the window, also for a block without history, because
  // the merge keeps the old words around the pair's own
  assign read_line = meta_q[READ_STAGE].addr[HIST_ADDR_W-1:HIST_OFFSET_W];

  always_comb begin
    for (int col = 0; col < HIST_COLS; col++) begin
      logic [HIST_COL_W-1:0] read_distance;
      logic [HIST_COL_W-1:0] write_distance;
      logic [HIST_ROW_W-1:0] read_row;
      logic [HIST_ROW_W-1:0] write_row;

      read_distance = HIST_COL_W'(col) - read_line[HIST_COL_W-1:0];
      write_distance = HIST_COL_W'(col) - write_line[HIST_COL_W-1:0];
      read_row = read_line[HIST_LINE_W-1:HIST_COL_W] +
          HIST_ROW_W'(HIST_COL_W'(col) < read_line[HIST_COL_W-1:0]);
      write_row = write_line[HIST_LINE_W-1:HIST_COL_W] +
          HIST_ROW_W'(HIST_COL_W'(col) < write_line[HIST_COL_W-1:0]);
      col_read[col] = stage_valid_q[READ_STAGE] &&
          (HIST_COL_W'(read_distance) < HIST_COL_W'(meta_q[READ_STAGE].lines));
      col_write[col] = HIST_COL_W'(write_distance) < HIST_COL_W'(write_count);
      col_row[col] = col_read[col] ? read_row : write_row;
      col_wdata[col] = write_data[0+:HIST_LINE_WORDS];
      for (int line = 1; line < HIST_SPAN_LINES; line++) begin
        if (write_distance == HIST_COL_W'(line)) begin
          col_wdata[col] = write_data[line*HIST_LINE_WORDS+:HIST_LINE_WORDS];
        end
      end
    end
  end

  for (genvar col = 0; col < HIST_COLS; col++) begin : g_col
    mfrb_fdmt_on_hist_col u_col (
      .clk           (clk),
      .rst_n         (rst_n),
      .hist_col_read (col_read[col]),
      .hist_col_write(col_write[col]),
      .hist_col_row  (col_row[col]),
      .hist_col_wdata(col_wdata[col]),
      .col_hist_rdata(col_rdata[col])
    );
  end

  // Put the window's lines in order, an octet of columns at a time
  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      for (int line = 0; line < HIST_SPAN_LINES; line++) begin
        logic [2:0] slot;

        slot = meta_q[7].addr[HIST_OFFSET_W+:3] + 3'(line);
        for (int octet = 0; octet < OCTETS; octet++) begin
          octet_q[line][octet] <= col_rdata[octet*8+32'(slot)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      for (int line = 0; line < HIST_SPAN_LINES; line++) begin
        logic [HIST_COL_W-1:0] col;

        col = meta_q[8].addr[HIST_OFFSET_W+:HIST_COL_W] + HIST_COL_W'(line);
        window_q[line*HIST_LINE_WORDS+:HIST_LINE_WORDS] <= octet_q[line][col>>3];
      end
    end
  end

  // Keep the old first and last line for the merge
  always_ff @(posedge clk) begin
    if (stage_valid_q[WINDOW_STAGE]) begin
      old_q[WINDOW_STAGE+1].head <= window_q[0+:HIST_LINE_WORDS];
      old_q[WINDOW_STAGE+1].tail <= window_q[0+:HIST_LINE_WORDS];
      for (int line = 1; line < HIST_SPAN_LINES; line++) begin
        if (HIST_SPAN_W'(line + 1) == meta_q[WINDOW_STAGE].lines) begin
          old_q[WINDOW_STAGE+1].tail <= window_q[line*HIST_LINE_WORDS+:HIST_LINE_WORDS];
        end
      end
    end
  end

  for (genvar stage = WINDOW_STAGE + 2; stage <= MERGE_STAGE; stage++) begin : g_old
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        old_q[stage] <= old_q[stage-1];
      end
    end
  end

  // Cut each row's words out of the window, eight words at a time
  always_ff @(posedge clk) begin
    if (stage_valid_q[WINDOW_STAGE]) begin
      for (int k = 0; k < 2; k++) begin
        logic [START_W-1:0] start;

        start = row_start(meta_q[WINDOW_STAGE].addr[HIST_OFFSET_W-1:0],
                          meta_q[WINDOW_STAGE].words[0], k);
        for (int word = 0; word < SHIFT_WORDS; word++) begin
          logic [INDEX_W-1:0] index;

          index = INDEX_W'(START_W'(start & ~START_W'(7))) + INDEX_W'(word);
          coarse_q[k][word] <= (32'(index) < HIST_SPAN_WORDS) ? window_q[index] : '0;
        end
      end
    end
  end

  // Shift each row by the rest of its start
  always_ff @(posedge clk) begin
    if (stage_valid_q[WINDOW_STAGE+1]) begin
      for (int k = 0; k < 2; k++) begin
        logic [2:0] start;

        start = 3'(row_start(meta_q[WINDOW_STAGE+1].addr[HIST_OFFSET_W-1:0],
                             meta_q[WINDOW_STAGE+1].words[0], k));
        for (int word = 0; word < HIST_FIELD_WORDS; word++) begin
          field_q[k][word] <= coarse_q[k][32'(start)+word];
        end
      end
    end
  end

  // Unpack the samples at the row's own width, or zero an empty history
  always_ff @(posedge clk) begin
    if (stage_valid_q[UNPACK_STAGE]) begin
      for (int k = 0; k < 2; k++) begin
        logic [FIELD_BITS-1:0] bits;

        bits = field_q[k];
        unpack_q[k] <= '0;
        for (int width = HIST_W_MIN; width <= HIST_W_MAX; width++) begin
          if (seq_hist_use && (32'(meta_q[UNPACK_STAGE].width[k]) == width)) begin
            for (int j = 0; j < BLOCK_LEN; j++) begin
              logic [BUF_W-1:0] sample;

              sample = '0;
              for (int bit_index = 0; bit_index < BUF_W; bit_index++) begin
                if (bit_index < width) begin
                  sample[bit_index] = bits[j*width+bit_index];
                end else begin
                  sample[bit_index] = bits[j*width+width-1];
                end
              end
              unpack_q[k][j] <= sample;
            end
          end
        end
      end
    end
  end

  assign hist_lan_field_s6  = unpack_q;
  assign hist_lan_lag_s6[0] = meta_q[TAIL_STAGE].lag[0];
  assign hist_lan_lag_s6[1] = meta_q[TAIL_STAGE].lag[1];

  // Keep the last Lmax samples of each new high row
  always_ff @(posedge clk) begin
    if (stage_valid_q[TAIL_STAGE]) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < BLOCK_LEN; j++) begin
          if (j < 32'(meta_q[TAIL_STAGE].lag[k])) begin
            tail_q[k][j] <= lan_hist_row_s6[k][BLOCK_LEN-32'(meta_q[TAIL_STAGE].lag[k])+j];
          end else begin
            tail_q[k][j] <= '0;
          end
        end
      end
    end
  end

  // Pack them at the row's own width
  always_ff @(posedge clk) begin
    if (stage_valid_q[TAIL_STAGE+1]) begin
      for (int k = 0; k < 2; k++) begin
        logic [FIELD_BITS-1:0] bits;

        bits = '0;
        for (int width = HIST_W_MIN; width <= HIST_W_MAX; width++) begin
          if (32'(meta_q[TAIL_STAGE+1].width[k]) == width) begin
            for (int j = 0; j < BLOCK_LEN; j++) begin
              for (int bit_index = 0; bit_index < width; bit_index++) begin
                bits[j*width+bit_index] = tail_q[k][j][bit_index];
              end
            end
          end
        end
        pack_q[k] <= bits;
      end
    end
  end

  // Shift each field by its start within eight words
  always_ff @(posedge clk) begin
    if (stage_valid_q[MERGE_STAGE-1]) begin
      for (int k = 0; k < 2; k++) begin
        logic [2:0] start;
        logic [HIST_RW_W-1:0] words;

        start = 3'(row_start(meta_q[MERGE_STAGE-1].addr[HIST_OFFSET_W-1:0],
                             meta_q[MERGE_STAGE-1].words[0], k));
        words = ((k == 0) || (meta_q[MERGE_STAGE-1].count == 2'd2)) ?
            meta_q[MERGE_STAGE-1].words[k] : '0;
        for (int word = 0; word < SHIFT_WORDS; word++) begin
          if ((word >= 32'(start)) && (word - 32'(start) < HIST_FIELD_WORDS)) begin
            fine_q[k][word] <= pack_q[k][word-32'(start)];
          end else begin
            fine_q[k][word] <= '0;
          end
          fine_mask_q[k][word] <= (word >= 32'(start)) && (word - 32'(start) < 32'(words));
        end
      end
    end
  end

  // Lay the new words over the old lines. The line before the pair's first
  // word comes from the carry when the previous pair left it there, because
  // this pair read that line before the previous pair's words were merged.
  assign carry_hit = carry_valid_q &&
      (carry_line_q == meta_q[MERGE_STAGE].addr[HIST_ADDR_W-1:HIST_OFFSET_W]);
  assign merge_end = END_W'(meta_q[MERGE_STAGE].addr[HIST_OFFSET_W-1:0]) +
      END_W'(meta_q[MERGE_STAGE].total);

  always_comb begin
    for (int line = 0; line < HIST_SPAN_LINES; line++) begin
      if ((line == 0) && carry_hit) begin
        merged[line*HIST_LINE_WORDS+:HIST_LINE_WORDS] = carry_q;
      end else if (HIST_SPAN_W'(line + 1) == meta_q[MERGE_STAGE].lines) begin
        merged[line*HIST_LINE_WORDS+:HIST_LINE_WORDS] = old_q[MERGE_STAGE].tail;
      end else begin
        merged[line*HIST_LINE_WORDS+:HIST_LINE_WORDS] = old_q[MERGE_STAGE].head;
      end
    end
    for (int k = 1; k >= 0; k--) begin
      logic [START_W-1:0] start;
      logic [INDEX_W-1:0] base;

      start =
          row_start(meta_q[MERGE_STAGE].addr[HIST_OFFSET_W-1:0], meta_q[MERGE_STAGE].words[0], k);
      base = INDEX_W'(START_W'(start & ~START_W'(7)));
      for (int index = 0; index < HIST_SPAN_WORDS; index++) begin
        if ((index >= 32'(base)) && (index - 32'(base) < SHIFT_WORDS) &&
            fine_mask_q[k][index-32'(base)]) begin
          merged[index] = fine_q[k][index-32'(base)];
        end
      end
    end
  end

  // Write the complete lines and carry a partial last line to the next pair
  assign flush = carry_valid_q && (stage_valid_q == '0) && !seq_hist_valid_s1 && !write_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      carry_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= stage_valid_q[MERGE_STAGE] && (merge_end >= END_W'(HIST_LINE_WORDS));
      if (stage_valid_q[MERGE_STAGE] && (meta_q[MERGE_STAGE].total != '0)) begin
        carry_valid_q <= merge_end[HIST_OFFSET_W-1:0] != '0;
      end else if (flush) begin
        carry_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[MERGE_STAGE] && (meta_q[MERGE_STAGE].total != '0)) begin
      carry_line_q <= meta_q[MERGE_STAGE].addr[HIST_ADDR_W-1:HIST_OFFSET_W] +
          HIST_LINE_W'(merge_end >> HIST_OFFSET_W);
      carry_q <= merged[HIST_LINE_WORDS*32'(merge_end>>HIST_OFFSET_W)+:HIST_LINE_WORDS];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[MERGE_STAGE]) begin
      write_line_q  <= meta_q[MERGE_STAGE].addr[HIST_ADDR_W-1:HIST_OFFSET_W];
      write_count_q <= HIST_SPAN_W'(merge_end >> HIST_OFFSET_W);
      write_data_q  <= merged;
    end
  end

  assign hist_wr_fire  = stage_valid_q[MERGE_STAGE];
  assign hist_wr_addr  = meta_q[MERGE_STAGE].addr;
  assign hist_wr_words = meta_q[MERGE_STAGE].total;

  // Send the complete lines, or the carry once the pipeline is empty
  always_comb begin
    if (write_valid_q) begin
      write_line  = write_line_q;
      write_count = write_count_q;
      write_data  = write_data_q;
    end else begin
      write_line = carry_line_q;
      write_count = HIST_SPAN_W'(flush);
      write_data = '0;
      write_data[0+:HIST_LINE_WORDS] = carry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_write_q <= 1'b0;
    end else begin
      col_write_q <= col_write != '0;
    end
  end

  assign hist_lan_busy = (stage_valid_q != '0) || (lead_valid_q != '0) || carry_valid_q ||
                         write_valid_q || col_write_q;

endmodule
