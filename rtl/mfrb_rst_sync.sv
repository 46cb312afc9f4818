// Reset synchronizer

module mfrb_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n
);

  localparam logic SHIFT_ENABLE = 1'b1;

  logic [STAGES-1:0] sync_chain;

  // Check the stage count
  if (STAGES < 2) begin : g_stages_check
    $error("mfrb_rst_sync needs at least two stages");
  end

  // Shift ones in after release
  // The chain shifts on every edge. A gated synchronizer stage would hold a
  // stale reset, so the enable is a constant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain <= '0;
    end else if (SHIFT_ENABLE) begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_chain[STAGES-1];

endmodule
