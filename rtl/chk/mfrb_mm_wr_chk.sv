// Memory manager write send checker

module mfrb_mm_wr_chk
  import mfrb_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  send_q,
  input logic [MM_CLIENTS-1:0] send_sel_q,
  input logic [MM_CLIENTS-1:0] pull_q,
  input logic [MM_CLIENTS-1:0] data_valid,
  input logic                  send_beat,
  input logic                  staged_valid_q,
  input logic                  w_in_ready
);

  // One client at a time, the one of the burst in progress
  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) send_q |-> $onehot(send_sel_q));

  a_pull_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pull_q));

  a_pull_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pull_q != '0) |-> send_q && ((pull_q & ~send_sel_q) == '0));

  // A staged beat always finds room in the data queue
  a_staged_room :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid_q |-> w_in_ready);

  a_staged_beat :
  assert property (@(posedge clk) disable iff (!rst_n) send_beat |=> staged_valid_q);

  a_beat_pulled :
  assert property (@(posedge clk) disable iff (!rst_n) send_beat |-> ((pull_q & data_valid) != '0));

  // Cover a pull repeated while a combiner's output stage refills
  c_pull_refill :
  cover property (@(posedge clk) disable iff (!rst_n) (pull_q != '0) && !send_beat);

  // Cover bursts of two clients back to back
  logic                  beat_q;
  logic [MM_CLIENTS-1:0] beat_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= 1'b0;
      beat_sel_q <= '0;
    end else begin
      beat_q     <= send_beat;
      beat_sel_q <= send_sel_q;
    end
  end

  c_client_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
                  beat_q && send_beat && (send_sel_q != beat_sel_q));

endmodule
