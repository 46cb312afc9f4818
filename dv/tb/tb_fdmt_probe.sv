// FDMT subsystem probe

module tb_fdmt_probe
  import mfrb_pkg::*;
(
  input logic                                        clk,
  input logic                                        rst_n,
  input ring_state_t [NUM_BEAMS-1:0][NUM_PASSES-1:0] rw_all_ring_state,
  input logic                                        rd_mm_rd_valid,
  input logic                                        mm_rd_rd_ready,
  input logic                                        mm_rd_rd_valid,
  input mm_rd_data_t                                 mm_rd_rd_data,
  input logic                                        off_mm_rd_valid,
  input logic                                        mm_off_rd_ready,
  input logic                                        mm_off_rd_valid,
  input mm_rd_data_t                                 mm_off_rd_data,
  input logic                                        fdmt_trl_valid,
  input fdmt_row_t                                   fdmt_trl_row,
  input logic                                        trl_fdmt_ready,
  input logic                                        fdmt_ctrl_block_start,
  input logic                                        fdmt_ctrl_block_done,
  input fdmt_blk_t                                   fdmt_ctrl_block
);

  import "DPI-C" function void tb_fdmt_cycle(
    input int reader_issued,
    input int reader_returned,
    input int engine_issued,
    input int engine_returned
  );
  import "DPI-C" function void tb_fdmt_block(
    input int     done,
    input int     beam,
    input int     pass,
    input longint start,
    input int     first,
    input int     bank
  );
  import "DPI-C" function void tb_fdmt_row(
    input int       beam,
    input int       pass,
    input longint   start,
    input int       first,
    input int       bank,
    input int       row,
    input int       last,
    input bit [511:0] samples
  );
  import "DPI-C" function void tb_fdmt_epoch(
    input int     beam,
    input int     pass,
    input longint epoch,
    input int     started
  );

  logic [SEQ_W-1:0] seen_epoch[NUM_BEAMS][NUM_PASSES];
  logic seen_started[NUM_BEAMS][NUM_PASSES];

  // Report reads in flight for clients 1 and 2
  always_ff @(posedge clk) begin
    if (rst_n) begin
      tb_fdmt_cycle(int'(rd_mm_rd_valid && mm_rd_rd_ready),
                    int'(mm_rd_rd_valid && mm_rd_rd_data.last),
                    int'(off_mm_rd_valid && mm_off_rd_ready),
                    int'(mm_off_rd_valid && mm_off_rd_data.last));
    end
  end

  // Report block strobes and rows
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (fdmt_ctrl_block_start || fdmt_ctrl_block_done) begin
        tb_fdmt_block(int'(fdmt_ctrl_block_done), int'(fdmt_ctrl_block.beam),
                      int'(fdmt_ctrl_block.pass), longint'(fdmt_ctrl_block.start),
                      int'(fdmt_ctrl_block.first), int'(fdmt_ctrl_block.bank));
      end
      if (fdmt_trl_valid && trl_fdmt_ready) begin
        tb_fdmt_row(int'(fdmt_trl_row.blk.beam), int'(fdmt_trl_row.blk.pass),
                    longint'(fdmt_trl_row.blk.start), int'(fdmt_trl_row.blk.first),
                    int'(fdmt_trl_row.blk.bank), int'(fdmt_trl_row.row), int'(fdmt_trl_row.last),
                    512'(fdmt_trl_row.sample));
      end
    end
  end

  // Report epoch changes of the ring writer
  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        if (!rst_n) begin
          seen_started[beam][pass] <= 1'b0;
          seen_epoch[beam][pass] <= '0;
        end else begin
          seen_started[beam][pass] <= rw_all_ring_state[beam][pass].started;
          seen_epoch[beam][pass] <= rw_all_ring_state[beam][pass].epoch;
          if (rw_all_ring_state[beam][pass].started != seen_started[beam][pass] ||
              rw_all_ring_state[beam][pass].epoch != seen_epoch[beam][pass]) begin
            tb_fdmt_epoch(beam, pass, longint'(rw_all_ring_state[beam][pass].epoch),
                          int'(rw_all_ring_state[beam][pass].started));
          end
        end
      end
    end
  end

endmodule
