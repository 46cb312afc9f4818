// FDMT row order checker

module mfrb_row_order_chk
  import mfrb_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      valid,
  input logic      ready,
  input fdmt_row_t row
);

  localparam int unsigned HALF_ROWS = NUM_DELAYS / 2;

  function automatic longint signed seq_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;

    diff = a - b;
    return longint'($signed(diff));
  endfunction

  // Unified rows of a pass
  function automatic logic [ROW_W-1:0] pass_first_row(logic [PASS_W-1:0] pass);
    case (pass)
      2'd0: return '0;
      2'd1: return ROW_W'(NUM_DELAYS);
      default: return ROW_W'(NUM_DELAYS + HALF_ROWS);
    endcase
  endfunction

  function automatic logic [ROW_W-1:0] pass_last_row(logic [PASS_W-1:0] pass);
    case (pass)
      2'd0: return ROW_W'(NUM_DELAYS - 1);
      2'd1: return ROW_W'(NUM_DELAYS + HALF_ROWS - 1);
      default: return ROW_W'(2 * NUM_DELAYS - 1);
    endcase
  endfunction

  logic             fire;
  logic [SEQ_W-1:0] row_end;

  assign fire = valid && ready;

  // Last full-rate sample of the block
  assign row_end = ((row.blk.start + SEQ_W'(BLOCK_LEN)) << row.blk.pass) - SEQ_W'(1);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      valid
  ) && (!valid || !$isunknown(
      row.blk
  ) && !$isunknown(
      row.row
  ) && !$isunknown(
      row.last
  )));

  a_pass :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> row.blk.pass < PASS_W'(NUM_PASSES));

  a_beam :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> 32'(row.blk.beam) < NUM_BEAMS);

  a_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> row.last == (row.row == pass_last_row(
      row.blk.pass
  )));

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic                   hit;
    logic                   open_q;
    fdmt_blk_t              block_q;
    logic      [ ROW_W-1:0] row_q;
    logic                   seen_q;
    logic      [ SEQ_W-1:0] end_q;
    logic      [PASS_W-1:0] pass_q;
    logic                   later;
    logic                   abandon;
    logic                   starts;

    assign hit = fire && (row.blk.beam == BEAM_W'(beam));

    // Accept a new first block over an open one, because a search clear can
    // cut the stream inside a block and every beam then restarts
    assign abandon = open_q && row.blk.first && (row.blk != block_q) && (row.row == pass_first_row(
        row.blk.pass
    ));
    assign starts = !open_q || abandon;

    // Keep the open block and the key of the last block
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q  <= 1'b0;
        block_q <= '0;
        row_q   <= '0;
        seen_q  <= 1'b0;
        end_q   <= '0;
        pass_q  <= '0;
      end else if (hit) begin
        open_q  <= !row.last;
        block_q <= row.blk;
        row_q   <= row.row;
        if (starts) begin
          seen_q <= 1'b1;
          end_q  <= row_end;
          pass_q <= row.blk.pass;
        end
      end
    end

    // Compare keys by end sample, then by pass
    assign later = (seq_diff(
        row_end, end_q
    ) > 0) || ((row_end == end_q) && (row.blk.pass > pass_q));

    // A block starts on the first row of its pass
    a_block_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      hit && starts |-> row.row == pass_first_row(
        row.blk.pass
    ));

    // Rows of a block come one by one, row-major
    a_row_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      hit && !starts |-> (row.blk == block_q) && (row.row == row_q + ROW_W'(1)));

    // Blocks of a beam in increasing key unless a new epoch starts
    a_key_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      hit && starts && seen_q && !row.blk.first |-> later);

    c_first_smaller :
    cover property (@(posedge clk) disable iff (!rst_n)
      hit && starts && seen_q && row.blk.first && !later);

    c_same_end :
    cover property (@(posedge clk) disable iff (!rst_n)
      hit && starts && seen_q && (row_end == end_q));
  end

endmodule
