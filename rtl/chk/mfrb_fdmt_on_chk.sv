// On-chip FDMT engine checker

module mfrb_fdmt_on_chk
  import mfrb_pkg::*;
  import mfrb_fdmt_tab_pkg::*;
  import mfrb_fdmt_on_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            ctrl_all_clear,
  input logic                            rd_on_valid,
  input fdmt_in_beat_t                   rd_on_beat,
  input logic                            on_rd_ready,
  input logic                            on_off_valid,
  input fdmt_row_t                       on_off_row,
  input logic                            off_on_ready,
  input logic                            on_ctrl_idle,
  input logic                            hist_rd_fire,
  input logic          [HIST_ADDR_W-1:0] hist_rd_addr,
  input logic          [    HIST_RW_W:0] hist_rd_words,
  input logic                            hist_wr_fire,
  input logic          [HIST_ADDR_W-1:0] hist_wr_addr,
  input logic          [    HIST_RW_W:0] hist_wr_words,
  input logic                            seq_ini_start,
  input logic                            seq_lan_start,
  input logic                            seq_buf_wr_half,
  input logic                            seq_buf_rd_half,
  input buf_wr_t       [  BUF_PORTS-1:0] ini_buf_wr,
  input buf_wr_t       [  BUF_PORTS-1:0] lan_buf_wr,
  input buf_rd_t       [  BUF_PORTS-1:0] lan_buf_rd,
  input buf_rd_t       [  BUF_PORTS-1:0] out_buf_rd
);

  localparam int unsigned BEATS_PER_BLOCK = IN_SAMPLES * SPEC_BEATS;

  logic in_fire;
  logic out_fire;
  int unsigned in_beats_q;
  int unsigned out_rows_q;
  fdmt_blk_t in_blk_q;
  fdmt_blk_t out_blk_q;
  int unsigned out_expected;
  logic lan_reading;
  logic out_reading;

  // Shadows of written history words and buffer rows
  bit hist_written[int unsigned];
  bit buf_written[2][BUF_PORTS][int unsigned];
  logic hist_ok;
  logic lan_read_ok;
  logic out_read_ok;
  logic [BUF_PORTS-1:0] recent_we_q;
  logic recent_half_q;
  logic [BUF_PORTS-1:0][BUF_ADDR_W-1:0] recent_addr_q;
  logic recent_ok;

  assign in_fire  = rd_on_valid && on_rd_ready;
  assign out_fire = on_off_valid && off_on_ready;

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !on_rd_ready && !on_off_valid);

  // Streams hold under back-pressure
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    rd_on_valid && !on_rd_ready |=> rd_on_valid && $stable(
      rd_on_beat
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    on_off_valid && !off_on_ready |=> on_off_valid && $stable(
      on_off_row
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_on_valid, on_rd_ready, on_off_valid, off_on_ready, on_ctrl_idle}
  ));

  // Count input beats and output rows per block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beats_q <= 0;
      out_rows_q <= 0;
    end else if (ctrl_all_clear) begin
      in_beats_q <= 0;
      out_rows_q <= 0;
    end else begin
      if (in_fire) begin
        in_beats_q <= rd_on_beat.last ? 0 : in_beats_q + 1;
        in_blk_q   <= rd_on_beat.blk;
      end
      if (out_fire) begin
        out_rows_q <= on_off_row.last ? 0 : out_rows_q + 1;
        out_blk_q  <= on_off_row.blk;
      end
    end
  end

  // Input framing
  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    in_fire |-> rd_on_beat.last == (in_beats_q == BEATS_PER_BLOCK - 1));

  a_in_sample :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    in_fire |-> 32'(rd_on_beat.sample) == in_beats_q / SPEC_BEATS);

  a_in_block :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    in_fire && (in_beats_q != 0) |-> rd_on_beat.blk == in_blk_q);

  // Output rows in table order, as many as the table lists
  assign out_expected = ROW_TOTAL[on_off_row.blk.pass][ONCHIP_LAST[on_off_row.blk.pass]];

  a_out_row :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_fire |-> 32'(on_off_row.row) == out_rows_q);

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_fire |-> on_off_row.last == (out_rows_q == out_expected - 1));

  a_out_block :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_fire && (out_rows_q != 0) |-> on_off_row.blk == out_blk_q);

  a_out_pass :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    out_fire |-> on_off_row.blk.pass < PASS_W'(NUM_PASSES));

  // A history word is read only after a block of this epoch has written it
  always_comb begin
    hist_ok = 1'b1;
    if (hist_rd_fire) begin
      for (int unsigned word = 0; word < 32'(hist_rd_words); word++) begin
        if (!hist_written.exists(32'(hist_rd_addr) + word)) hist_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_written.delete();
    end else if (ctrl_all_clear) begin
      hist_written.delete();
    end else if (hist_wr_fire) begin
      for (int unsigned word = 0; word < 32'(hist_wr_words); word++) begin
        hist_written[32'(hist_wr_addr)+word] = 1'b1;
      end
    end
  end

  a_hist_written :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) hist_ok);

  // Never write the half that the iteration reads
  assign lan_reading = (lan_buf_rd[0].re || lan_buf_rd[1].re || lan_buf_rd[2].re || lan_buf_rd[3].re);

  a_pingpong :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    lan_reading |-> seq_buf_rd_half != seq_buf_wr_half);

  // The buffer registers the read half, so no read follows a change of it at once
  assign out_reading = (out_buf_rd[0].re || out_buf_rd[1].re || out_buf_rd[2].re || out_buf_rd[3].re);

  a_half_settled :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    lan_reading || out_reading |-> $stable(
      seq_buf_rd_half
  ));

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    !((ini_buf_wr[0].we || ini_buf_wr[1].we || ini_buf_wr[2].we || ini_buf_wr[3].we) &&
      (lan_buf_wr[0].we || lan_buf_wr[1].we || lan_buf_wr[2].we || lan_buf_wr[3].we)));

  // Readers see only rows written since the half was last taken for writing
  always_comb begin
    lan_read_ok = 1'b1;
    out_read_ok = 1'b1;
    for (int unsigned port = 0; port < BUF_PORTS; port++) begin
      if (lan_buf_rd[port].re && !buf_written[seq_buf_rd_half][port].exists(
              32'(lan_buf_rd[port].addr)
          )) begin
        lan_read_ok = 1'b0;
      end
      if (out_buf_rd[port].re && !buf_written[!seq_buf_rd_half][port].exists(
              32'(out_buf_rd[port].addr)
          )) begin
        out_read_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int half = 0; half < 2; half++) begin
        for (int port = 0; port < BUF_PORTS; port++) buf_written[half][port].delete();
      end
    end else if (ctrl_all_clear) begin
      for (int half = 0; half < 2; half++) begin
        for (int port = 0; port < BUF_PORTS; port++) buf_written[half][port].delete();
      end
    end else begin
      if (seq_ini_start || seq_lan_start) begin
        for (int port = 0; port < BUF_PORTS; port++) begin
          buf_written[seq_ini_start?seq_buf_rd_half : seq_buf_wr_half][port].delete();
        end
      end
      for (int port = 0; port < BUF_PORTS; port++) begin
        if (ini_buf_wr[port].we)
          buf_written[seq_buf_wr_half][port][32'(ini_buf_wr[port].addr)] = 1'b1;
        if (lan_buf_wr[port].we)
          buf_written[seq_buf_wr_half][port][32'(lan_buf_wr[port].addr)] = 1'b1;
      end
    end
  end

  a_lan_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) lan_read_ok);

  a_out_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) out_read_ok);

  // The buffer registers its writes once more than its reads, so no read may
  // reach a word written in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_we_q <= '0;
    end else begin
      for (int port = 0; port < BUF_PORTS; port++) begin
        recent_we_q[port] <= ini_buf_wr[port].we || lan_buf_wr[port].we;
      end
    end
  end

  always_ff @(posedge clk) begin
    recent_half_q <= seq_buf_wr_half;
    for (int port = 0; port < BUF_PORTS; port++) begin
      recent_addr_q[port] <= ini_buf_wr[port].we ? ini_buf_wr[port].addr : lan_buf_wr[port].addr;
    end
  end

  always_comb begin
    recent_ok = 1'b1;
    for (int port = 0; port < BUF_PORTS; port++) begin
      if (recent_we_q[port] && lan_buf_rd[port].re && (recent_half_q == seq_buf_rd_half) &&
          (recent_addr_q[port] == lan_buf_rd[port].addr)) begin
        recent_ok = 1'b0;
      end
      if (recent_we_q[port] && out_buf_rd[port].re && (recent_half_q != seq_buf_rd_half) &&
          (recent_addr_q[port] == out_buf_rd[port].addr)) begin
        recent_ok = 1'b0;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear) recent_ok);

  // Cover back-to-back blocks and output back-pressure
  c_out_stall :
  cover property (@(posedge clk) on_off_valid && !off_on_ready);

endmodule
