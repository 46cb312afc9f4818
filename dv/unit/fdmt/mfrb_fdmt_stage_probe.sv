// FDMT stage probe

module mfrb_fdmt_stage_probe
  import mfrb_pkg::*;
#(
  parameter int STAGE = 0
) (
  input logic      clk,
  input logic      rst_n,
  input logic      enter_fire,
  input logic      enter_last,
  input fdmt_blk_t enter_blk,
  input logic      leave_fire,
  input logic      leave_last,
  input fdmt_blk_t leave_blk
);

  import "DPI-C" function void tb_fdmt_stage(
    input int     stage,
    input int     leave,
    input int     beam,
    input int     pass,
    input longint start
  );

  logic enter_open;

  // Track transfers that span several beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_open <= 1'b0;
    end else if (enter_fire) begin
      enter_open <= !enter_last;
    end
  end

  // Report a block entering on its first beat and leaving on its last
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (enter_fire && !enter_open) begin
        tb_fdmt_stage(STAGE, 0, int'(enter_blk.beam), int'(enter_blk.pass),
                      longint'(enter_blk.start));
      end
      if (leave_fire && leave_last) begin
        tb_fdmt_stage(STAGE, 1, int'(leave_blk.beam), int'(leave_blk.pass),
                      longint'(leave_blk.start));
      end
    end
  end

endmodule
