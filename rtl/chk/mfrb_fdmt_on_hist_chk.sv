// On-chip FDMT history checker

module mfrb_fdmt_on_hist_chk
  import mfrb_fdmt_on_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   ctrl_all_clear,
  input logic [  HIST_COLS-1:0] col_read,
  input logic [  HIST_COLS-1:0] col_write,
  input logic                   read_valid,
  input logic [HIST_LINE_W-1:0] read_line,
  input logic [HIST_SPAN_W-1:0] read_lines,
  input logic                   merge_valid,
  input logic [    HIST_RW_W:0] merge_words,
  input logic                   carry_valid_q,
  input logic                   carry_hit
);

  // A column is read or written, never both, because its macros have one port
  a_col_port :
  assert property (@(posedge clk) disable iff (!rst_n) (col_read & col_write) == '0);

  // A read stays inside the columns' lines
  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> (read_lines <= HIST_SPAN_W'(HIST_SPAN_LINES)) &&
                   (longint'(read_line) + longint'(read_lines) <=
                    longint'(HIST_COLS) * longint'(HIST_COL_LINES)));

  // The rows of an iteration follow each other, so a carried line is always
  // the next pair's first line
  a_carry_next :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    merge_valid && (merge_words != '0) && carry_valid_q |-> carry_hit);

  c_carry_hit :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid && carry_hit);

endmodule
