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

  localparam int unsigned FIRST_STAGE = 2;
  localparam int unsigned LAST_STAGE = 9;
  localparam int unsigned OFFSET_W = $clog2(HIST_BEAM_WORDS + 1);
  localparam int unsigned FIELD_BITS = HIST_FIELD_WORDS * HIST_WORD_W;

  typedef logic [HIST_BANKS-1:0][HIST_WORD_W-1:0] line_t;

  // Fields of the new high rows of one pair
  typedef struct packed {
    logic [1:0]                   count;
    logic [HIST_ADDR_W-1:0]       addr;
    logic [1:0][HIST_RW_W-1:0]    words;
    logic [1:0][HIST_WIDTH_W-1:0] width;
    logic [1:0][LAG_W-1:0]        lag;
  } meta_t;

  logic   [LAST_STAGE:FIRST_STAGE]                  stage_valid_q;
  meta_t                                            meta_q         [LAST_STAGE+1];
  logic   [          OFFSET_W-1:0]                  offset_s2_q;
  logic                                             pair_unused;
  logic   [         NUM_BEAMS-1:0][HIST_ADDR_W-1:0] beam_base;

  logic   [       HIST_LINE_W-1:0]                  line_s3;
  logic   [       HIST_BANK_W-1:0]                  bank_s3;
  logic   [           HIST_RW_W:0]                  total_s3;
  logic   [        HIST_BANKS-1:0]                  read_enable;
  logic   [        HIST_BANKS-1:0][HIST_LINE_W-1:0] read_line;
  line_t                                            read_data;
  field_t [                   1:0]                  field_q;
  row_t   [                   1:0]                  unpack_q;

  row_t   [                   1:0]                  tail_q;
  field_t [                   1:0]                  pack_q;
  logic   [        HIST_BANKS-1:0]                  write_enable_q;
  logic   [        HIST_BANKS-1:0][HIST_LINE_W-1:0] write_line_q;
  line_t                                            write_data_q;

  // Base word of every beam
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam_base
    assign beam_base[beam] = HIST_ADDR_W'(beam * HIST_BEAM_WORDS);
  end

  assign pair_unused = ^{seq_hist_pair_s1.out_valid, seq_hist_pair_s1.d_lo, seq_hist_pair_s1.low_sel,
                        seq_hist_pair_s1.high_sel, seq_hist_pair_s1.low_new, seq_hist_pair_s1.low_pos,
                        seq_hist_pair_s1.high_pos, seq_hist_pair_s1.wr_group, seq_hist_pair_s1.wr_pos};

  // Track the pairs that move history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {
        stage_valid_q[LAST_STAGE-1:FIRST_STAGE],
        seq_hist_valid_s1 && (seq_hist_pair_s1.high_new != '0)
      };
    end
  end

  // Look up the two rows that follow
  always_ff @(posedge clk) begin
    if (seq_hist_valid_s1) begin
      meta_q[FIRST_STAGE].count <= seq_hist_pair_s1.high_new;
      meta_q[FIRST_STAGE].addr <= '0;
      offset_s2_q <= OFFSET_W'(HIST_OFFSET[seq_hist_pair_s1.hist_entry[0]]);
      for (int k = 0; k < 2; k++) begin
        logic [HIST_IDX_W-1:0] entry;

        entry = seq_hist_pair_s1.hist_entry[k];
        meta_q[FIRST_STAGE].words[k] <= HIST_RW_W'(HIST_ROW_WORDS[entry]);
        meta_q[FIRST_STAGE].width[k] <= HIST_WIDTH_W'(HIST_WIDTH[entry]);
        meta_q[FIRST_STAGE].lag[k]   <= LAG_W'(HIST_LAG_MAX[entry]);
      end
    end
  end

  // Add the beam base
  always_ff @(posedge clk) begin
    if (stage_valid_q[FIRST_STAGE]) begin
      meta_q[FIRST_STAGE+1] <= meta_q[FIRST_STAGE];
      meta_q[FIRST_STAGE+1].addr <= beam_base[seq_hist_beam] + HIST_ADDR_W'(offset_s2_q);
    end
  end

  for (genvar stage = FIRST_STAGE + 2; stage <= LAST_STAGE; stage++) begin : g_meta
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Read the banks that hold the pair's words
  assign line_s3 = meta_q[3].addr[HIST_ADDR_W-1:HIST_BANK_W];
  assign bank_s3 = meta_q[3].addr[HIST_BANK_W-1:0];
  assign total_s3 = (HIST_RW_W + 1)'(meta_q[3].words[0]) +
      ((meta_q[3].count == 2'd2) ? (HIST_RW_W + 1)'(meta_q[3].words[1]) : '0);

  always_comb begin
    for (int bank = 0; bank < HIST_BANKS; bank++) begin
      logic [HIST_BANK_W-1:0] distance;

      distance = HIST_BANK_W'(bank) - bank_s3;
      read_enable[bank] = stage_valid_q[3] && ((HIST_RW_W + 1)'(distance) < total_s3);
      read_line[bank] = line_s3 + HIST_LINE_W'(HIST_BANK_W'(bank) < bank_s3);
    end
  end

  assign hist_rd_fire  = stage_valid_q[3] && seq_hist_use;
  assign hist_rd_addr  = meta_q[3].addr;
  assign hist_rd_words = total_s3;

  // Rotate each row's words to the front
  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      for (int k = 0; k < 2; k++) begin
        logic [HIST_BANK_W-1:0] start;

        start = meta_q[4].addr[HIST_BANK_W-1:0] +
            ((k == 1) ? HIST_BANK_W'(meta_q[4].words[0]) : '0);
        for (int word = 0; word < HIST_FIELD_WORDS; word++) begin
          field_q[k][word] <= read_data[start+HIST_BANK_W'(word)];
        end
      end
    end
  end

  // Unpack the samples at the row's own width, or zero an empty history
  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      for (int k = 0; k < 2; k++) begin
        logic [FIELD_BITS-1:0] bits;

        bits = field_q[k];
        unpack_q[k] <= '0;
        for (int width = HIST_W_MIN; width <= HIST_W_MAX; width++) begin
          if (seq_hist_use && (32'(meta_q[5].width[k]) == width)) begin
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
  assign hist_lan_lag_s6[0] = meta_q[6].lag[0];
  assign hist_lan_lag_s6[1] = meta_q[6].lag[1];

  // Keep the last Lmax samples of each new high row
  always_ff @(posedge clk) begin
    if (stage_valid_q[6]) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < BLOCK_LEN; j++) begin
          if (j < 32'(meta_q[6].lag[k])) begin
            tail_q[k][j] <= lan_hist_row_s6[k][BLOCK_LEN-32'(meta_q[6].lag[k])+j];
          end else begin
            tail_q[k][j] <= '0;
          end
        end
      end
    end
  end

  // Pack them at the row's own width
  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      for (int k = 0; k < 2; k++) begin
        logic [FIELD_BITS-1:0] bits;

        bits = '0;
        for (int width = HIST_W_MIN; width <= HIST_W_MAX; width++) begin
          if (32'(meta_q[7].width[k]) == width) begin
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

  // Place both fields on their banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_enable_q <= '0;
    end else if (ctrl_all_clear) begin
      write_enable_q <= '0;
    end else begin
      for (int bank = 0; bank < HIST_BANKS; bank++) begin
        logic [HIST_BANK_W-1:0] distance;
        logic [    HIST_RW_W:0] total;

        distance = HIST_BANK_W'(bank) - meta_q[8].addr[HIST_BANK_W-1:0];
        total = (HIST_RW_W + 1)'(meta_q[8].words[0]) +
            ((meta_q[8].count == 2'd2) ? (HIST_RW_W + 1)'(meta_q[8].words[1]) : '0);
        write_enable_q[bank] <= stage_valid_q[8] && ((HIST_RW_W + 1)'(distance) < total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      for (int bank = 0; bank < HIST_BANKS; bank++) begin
        logic [HIST_BANK_W-1:0] distance;

        distance = HIST_BANK_W'(bank) - meta_q[8].addr[HIST_BANK_W-1:0];
        write_line_q[bank] <= meta_q[8].addr[HIST_ADDR_W-1:HIST_BANK_W] +
            HIST_LINE_W'(HIST_BANK_W'(bank) < meta_q[8].addr[HIST_BANK_W-1:0]);
        if ((HIST_RW_W + 1)'(distance) < (HIST_RW_W + 1)'(meta_q[8].words[0])) begin
          write_data_q[bank] <= pack_q[0][HIST_RW_W'(distance)];
        end else begin
          write_data_q[bank] <= pack_q[1][HIST_RW_W'(distance-HIST_BANK_W'(meta_q[8].words[0]))];
        end
      end
    end
  end

  assign hist_wr_fire = stage_valid_q[9];
  assign hist_wr_addr = meta_q[9].addr;
  assign hist_wr_words = (HIST_RW_W + 1)'(meta_q[9].words[0]) +
      ((meta_q[9].count == 2'd2) ? (HIST_RW_W + 1)'(meta_q[9].words[1]) : '0);

  // History banks of 16-bit words, interleaved by word address
  for (genvar bank = 0; bank < HIST_BANKS; bank++) begin : g_bank
    mfrb_ram_1r1w #(
      .DEPTH(HIST_LINES),
      .WIDTH(HIST_WORD_W)
    ) u_ram (
      .clk  (clk),
      .re   (read_enable[bank]),
      .raddr(read_line[bank][$clog2(HIST_LINES)-1:0]),
      .rdata(read_data[bank]),
      .we   (write_enable_q[bank]),
      .waddr(write_line_q[bank][$clog2(HIST_LINES)-1:0]),
      .wdata(write_data_q[bank])
    );
  end

  assign hist_lan_busy = stage_valid_q != '0;

endmodule
