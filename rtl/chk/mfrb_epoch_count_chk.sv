// Beam epoch count checker

module mfrb_epoch_count_chk
  import mfrb_pkg::*;
(
  input logic                                    clk,
  input logic                                    rst_n,
  input logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] sched_count,
  input logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] clu_count,
  input logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] adm_count
);

  // The counters follow the same pass-0 ring state and step on the same
  // edge, so they are compared in every cycle without a delay
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    a_same_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (sched_count[beam] == adm_count[beam]) && (clu_count[beam] == adm_count[beam]))
    else
      $error(
          "beam %0d: scheduler counts epoch %0d, clustering %0d, cut-out admission %0d",
          beam,
          sched_count[beam],
          clu_count[beam],
          adm_count[beam]
      );

    c_second_epoch :
    cover property (@(posedge clk) disable iff (!rst_n) sched_count[beam] == EPOCH_COUNT_W'(2));
  end

endmodule
