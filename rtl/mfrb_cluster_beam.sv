// Cluster per-beam state

module mfrb_cluster_beam
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       ctrl_all_clear,
  input  logic [         BEAM_W-1:0] beam,
  input  logic [          SEQ_W-1:0] block_end,
  input  logic [         PASS_W-1:0] block_pass,
  input  logic                       block_first,
  input  logic [      NUM_BEAMS-1:0] rw_clu_generation,
  input  logic                       fdmt_clu_issue,
  input  logic [         BEAM_W-1:0] fdmt_clu_issue_beam,
  input  logic                       start_swap,
  input  logic                       start_key,
  input  logic                       start_done,
  input  logic                       ram_we,
  input  logic [CLUSTER_ENTRIES-1:0] table_valid,
  input  logic                       floor_write,
  input  logic                       floor_clear,
  input  logic [          SEQ_W-1:0] floor_next,
  output logic                       resident_hit,
  output logic                       resident_valid,
  output logic [         BEAM_W-1:0] ram_raddr,
  output logic [         BEAM_W-1:0] ram_waddr,
  output logic [CLUSTER_ENTRIES-1:0] load_valid,
  output logic                       time_back,
  output logic [  EPOCH_COUNT_W-1:0] epoch_count,
  output logic                       old_epoch,
  output logic                       floor_valid,
  output logic [          SEQ_W-1:0] floor_seq
);

  logic                                      key_greater;
  logic [    SEQ_W-1:0]                      key_diff;

  logic                                      back_q;
  logic                                      last_valid_q;
  logic [    SEQ_W-1:0]                      last_end_q;
  logic [   PASS_W-1:0]                      last_pass_q;
  logic                                      resident_valid_q;
  logic [   BEAM_W-1:0]                      resident_q;
  logic                                      floor_valid_q;
  logic [    SEQ_W-1:0]                      floor_q;
  logic [NUM_BEAMS-1:0]                      beam_floor_valid_q;
  logic [NUM_BEAMS-1:0][          SEQ_W-1:0] beam_floor_q;
  logic [NUM_BEAMS-1:0]                      beam_last_valid_q;
  logic [NUM_BEAMS-1:0][          SEQ_W-1:0] beam_last_end_q;
  logic [NUM_BEAMS-1:0][         PASS_W-1:0] beam_last_pass_q;
  logic [NUM_BEAMS-1:0][CLUSTER_ENTRIES-1:0] beam_valid_q;

  // Take the last key of the block's beam
  always_ff @(posedge clk) begin
    if (start_swap) begin
      last_valid_q <= beam_last_valid_q[beam];
      last_end_q   <= beam_last_end_q[beam];
      last_pass_q  <= beam_last_pass_q[beam];
    end
  end

  // Order the block key after the beam's last one
  assign key_diff = block_end - last_end_q;
  assign key_greater = (key_diff != '0 && !key_diff[SEQ_W-1]) ||
                       (key_diff == '0 && block_pass > last_pass_q);

  always_ff @(posedge clk) begin
    if (start_key) begin
      back_q <= block_first && last_valid_q && !key_greater;
    end
  end

  assign time_back = back_q;

  // Count the restarts of every beam as the pass-0 generation toggles
  logic [NUM_BEAMS-1:0]                    generation_q;
  logic [NUM_BEAMS-1:0]                    moved;
  logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] beam_epoch_count;
  logic [NUM_BEAMS-1:0][EPOCH_COUNT_W-1:0] epoch_count_q;
  logic [NUM_BEAMS-1:0]                    issued;
  logic [NUM_BEAMS-1:0]                    started;
  logic [NUM_BEAMS-1:0][BEAM_BLOCKS_W-1:0] waiting;
  logic [NUM_BEAMS-1:0][BEAM_BLOCKS_W-1:0] waiting_q;
  logic [NUM_BEAMS-1:0][BEAM_BLOCKS_W-1:0] older_q;
  logic [NUM_BEAMS-1:0]                    block_behind;
  logic [NUM_BEAMS-1:0]                    behind_q;

  for (genvar index = 0; index < NUM_BEAMS; index++) begin : g_epoch
    assign moved[index] = rw_clu_generation[index] != generation_q[index];
    assign beam_epoch_count[index] = epoch_count_q[index] + EPOCH_COUNT_W'(moved[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        generation_q[index]  <= 1'b0;
        epoch_count_q[index] <= '0;
      end else if (ctrl_all_clear) begin
        generation_q[index]  <= 1'b0;
        epoch_count_q[index] <= '0;
      end else if (moved[index]) begin
        generation_q[index]  <= rw_clu_generation[index];
        epoch_count_q[index] <= beam_epoch_count[index];
      end
    end

    // Count the blocks issued and not yet started
    assign issued[index] = fdmt_clu_issue && (fdmt_clu_issue_beam == BEAM_W'(index));
    assign started[index] = start_done && (beam == BEAM_W'(index));
    assign waiting[index] = waiting_q[index] + BEAM_BLOCKS_W'(issued[index]) -
                            BEAM_BLOCKS_W'(started[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[index] <= '0;
      end else if (ctrl_all_clear) begin
        waiting_q[index] <= '0;
      end else if (issued[index] || started[index]) begin
        waiting_q[index] <= waiting[index];
      end
    end

    // Keep the blocks issued before the last restart. An issue strobe in the
    // cycle of a restart counts among them, because the strobe is registered
    // and its block was issued in the cycle before.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[index] <= '0;
      end else if (ctrl_all_clear) begin
        older_q[index] <= '0;
      end else if (moved[index]) begin
        older_q[index] <= waiting[index];
      end else if (started[index] && (older_q[index] != '0)) begin
        older_q[index] <= older_q[index] - 1'b1;
      end
    end

    // Judge a starting block by the older blocks still to start, because the
    // blocks of a beam start in issue order. A restart in its start cycle
    // makes it older as well.
    assign block_behind[index] = moved[index] || (older_q[index] != '0);

    // Mark the beam's clusters as of an earlier epoch. A block sets the mark
    // only after its flush, because the flushed clusters belong to the block
    // before it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        behind_q[index] <= 1'b0;
      end else if (ctrl_all_clear) begin
        behind_q[index] <= 1'b0;
      end else if (started[index]) begin
        behind_q[index] <= block_behind[index];
      end else if (moved[index]) begin
        behind_q[index] <= 1'b1;
      end
    end
  end

  assign epoch_count = beam_epoch_count[beam];
  assign old_epoch   = behind_q[beam] || moved[beam];

  // Follow the beam whose table is in the flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_valid_q <= 1'b0;
      resident_q <= '0;
    end else if (ctrl_all_clear) begin
      resident_valid_q <= 1'b0;
      resident_q <= '0;
    end else if (start_swap) begin
      resident_valid_q <= 1'b1;
      resident_q <= beam;
    end
  end

  assign resident_hit = resident_valid_q && (resident_q == beam);
  assign resident_valid = resident_valid_q;
  assign ram_raddr = beam;
  assign ram_waddr = resident_q;
  assign load_valid = beam_valid_q[beam];

  // Keep the valid bits of the beams in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      beam_valid_q <= '0;
    end else if (ram_we) begin
      beam_valid_q[resident_q] <= table_valid;
    end
  end

  // Keep the last key of every beam
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_last_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      beam_last_valid_q <= '0;
    end else if (start_key) begin
      beam_last_valid_q[beam] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_key) begin
      beam_last_end_q[beam]  <= block_end;
      beam_last_pass_q[beam] <= block_pass;
    end
  end

  // Keep the floor of the working beam and of every beam
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_valid_q <= 1'b0;
    end else if (ctrl_all_clear || floor_clear) begin
      floor_valid_q <= 1'b0;
    end else if (start_swap) begin
      floor_valid_q <= beam_floor_valid_q[beam];
    end else if (floor_write) begin
      floor_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_swap) begin
      floor_q <= beam_floor_q[beam];
    end else if (floor_write) begin
      floor_q <= floor_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_floor_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      beam_floor_valid_q <= '0;
    end else if (floor_clear || floor_write) begin
      beam_floor_valid_q[beam] <= floor_write;
    end
  end

  always_ff @(posedge clk) begin
    if (floor_write) begin
      beam_floor_q[beam] <= floor_next;
    end
  end

  assign floor_valid = floor_valid_q;
  assign floor_seq   = floor_q;

endmodule
