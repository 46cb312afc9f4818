// Pulse injector checker

module mfrb_inj_chk
  import mfrb_pkg::*;
#(
  parameter int unsigned SWEEP_W = $clog2(4 * NUM_DELAYS),
  parameter int unsigned TOTAL_W = 8 + $clog2(NUM_INJ)
) (
  input logic                                                 clk,
  input logic                                                 rst_n,
  input logic                                                 ctrl_all_clear,
  input cfg_commit_t                                          ctrl_all_commit,
  input logic                                                 nrm_inj_valid,
  input nrm_beat_t                                            nrm_inj_beat,
  input logic                                                 inj_nrm_ready,
  input logic                                                 inj_dec_valid,
  input nrm_beat_t                                            inj_dec_beat,
  input logic                                                 dec_inj_ready,
  input logic                                                 inj_ctrl_idle,
  input logic                                                 take,
  input logic                                                 entry_valid_q,
  input logic                                                 entry_ready,
  input nrm_beat_t                                            entry_beat_q,
  input logic                                                 skid_valid_q,
  input logic                                                 out_push,
  input logic                                                 out_in_ready,
  input logic        [         7:4]                           data_at,
  input logic        [ NUM_INJ-1:0][ FE_LANES:0][SWEEP_W-1:0] offset_s7,
  input logic                                                 zero_dm_s1,
  input logic                                                 fill_valid_s8,
  input logic        [FE_LANES-1:0][TOTAL_W-1:0]              total_s8
);

  localparam int unsigned OUT_COUNT_W = $clog2(FE_BEATS + 1);

  logic in_take;
  logic out_take;
  logic [OUT_COUNT_W-1:0] out_left_q;
  logic programmed_q;
  logic commit_enabled;
  nrm_beat_t shadow_queue[$];
  logic expected_valid;
  nrm_beat_t expected;
  logic [FE_BEAT_W-1:0] offset_beat_q;
  logic [NUM_INJ-1:0][SWEEP_W-1:0] offset_top_q;

  // Mean removal shadow
  typedef logic [FE_LANES-1:0][TOTAL_W-1:0] totals_t;
  totals_t total_queue[$];
  longint unsigned power_queue[$];
  logic zero_dm_queue[$];
  logic desc_spectrum_q;
  logic [FE_BEAT_W-1:0] fill_beat_q;
  longint unsigned fill_power_q;
  longint unsigned out_power_q;
  logic out_zero_dm_q;
  logic out_spectrum;
  logic out_data;
  logic [FE_LANES-1:0][7:0] expected_sample;

  assign in_take  = nrm_inj_valid && inj_nrm_ready;
  assign out_take = inj_dec_valid && dec_inj_ready;

  // Note whether any committed set has enabled a program
  always_comb begin
    inj_prog_t committed;
    commit_enabled = 1'b0;
    for (int prog = 0; prog < NUM_INJ; prog++) begin
      committed = inj_prog_t'(ctrl_all_commit.set.inj[prog]);
      commit_enabled = commit_enabled || committed.enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      programmed_q <= 1'b0;
    end else if (ctrl_all_commit.valid && commit_enabled) begin
      programmed_q <= 1'b1;
    end
  end

  // Remember every input beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_queue.delete();
    end else if (ctrl_all_clear) begin
      shadow_queue.delete();
    end else begin
      if (out_take && (shadow_queue.size() != 0)) begin
        void'(shadow_queue.pop_front());
      end
      if (in_take) begin
        shadow_queue.push_back(nrm_inj_beat);
      end
    end
  end

  always_comb begin
    expected_valid = shadow_queue.size() != 0;
    expected = expected_valid ? shadow_queue[0] : '0;
  end

  // Count the data beats still owed by the current item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_left_q <= '0;
    end else if (ctrl_all_clear) begin
      out_left_q <= '0;
    end else if (out_take) begin
      if (inj_dec_beat.is_desc) begin
        out_left_q <= (inj_dec_beat.desc.kind == FE_SPECTRUM) ? OUT_COUNT_W'(FE_BEATS) : '0;
      end else begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  // Follow the data beats through the offset stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_beat_q <= '0;
    end else if (ctrl_all_clear) begin
      offset_beat_q <= '0;
    end else if (data_at[7]) begin
      offset_beat_q <= (offset_beat_q == FE_BEAT_W'(FE_BEATS - 1)) ? '0 : offset_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_at[7]) begin
      for (int prog = 0; prog < NUM_INJ; prog++) begin
        offset_top_q[prog] <= offset_s7[prog][FE_LANES];
      end
    end
  end

  // Shadow the totals and the spectrum sums as the beats are stored
  assign out_spectrum = out_take && inj_dec_beat.is_desc && (inj_dec_beat.desc.kind == FE_SPECTRUM);
  assign out_data = out_take && !inj_dec_beat.is_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    longint unsigned beat_power;
    beat_power = 0;
    if (!rst_n) begin
      total_queue.delete();
      power_queue.delete();
      zero_dm_queue.delete();
      desc_spectrum_q <= 1'b0;
      fill_beat_q <= '0;
      fill_power_q <= 0;
      out_power_q <= 0;
      out_zero_dm_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      total_queue.delete();
      power_queue.delete();
      zero_dm_queue.delete();
      desc_spectrum_q <= 1'b0;
      fill_beat_q <= '0;
      fill_power_q <= 0;
    end else begin
      if (fill_valid_s8) begin
        total_queue.push_back(total_s8);
        beat_power = fill_power_q;
        for (int lane = 0; lane < FE_LANES; lane++) begin
          beat_power += longint'(total_s8[lane]);
        end
        if (fill_beat_q == FE_BEAT_W'(FE_BEATS - 1)) begin
          power_queue.push_back(beat_power);
          fill_power_q <= 0;
          fill_beat_q  <= '0;
        end else begin
          fill_power_q <= beat_power;
          fill_beat_q  <= fill_beat_q + 1'b1;
        end
      end

      // The bank of a descriptor is chosen in the cycle after it leaves the entry register
      desc_spectrum_q <= take && entry_beat_q.is_desc && (entry_beat_q.desc.kind == FE_SPECTRUM);
      if (desc_spectrum_q) begin
        zero_dm_queue.push_back(zero_dm_s1);
      end

      if (out_spectrum && (power_queue.size() != 0) && (zero_dm_queue.size() != 0)) begin
        out_power_q   <= power_queue.pop_front();
        out_zero_dm_q <= zero_dm_queue.pop_front();
      end
      if (out_data && (total_queue.size() != 0)) begin
        void'(total_queue.pop_front());
      end
    end
  end

  // Work out the expected sample with products
  always_comb begin
    longint unsigned channel;
    longint unsigned share;
    longint signed   value;
    channel = 0;
    share = 0;
    value = 0;
    expected_sample = '0;
    if (expected_valid && (total_queue.size() != 0)) begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        channel = (longint'(FE_BEATS) - longint'(out_left_q)) * FE_LANES + longint'(lane);
        share = out_zero_dm_q ?
            ((out_power_q * (channel + 1)) >> CHAN_W) - ((out_power_q * channel) >> CHAN_W) : 0;
        value = longint'($signed(expected.sample[lane])) + longint'(total_queue[0][lane]) -
            longint'(share);
        value = (value > 127) ? 127 : ((value < -128) ? -128 : value);
        expected_sample[lane] = 8'(value);
      end
    end
  end

  // Reduce the queue checks to single bits
  // The simulator copies every variable that a property reads on each
  // evaluation, and a copied queue allocates memory. These results are public
  // so that their expressions are not folded back into the properties.
  logic sum_known  /* verilator public_flat_rd */;
  logic sample_expected  /* verilator public_flat_rd */;

  always_comb begin
    sum_known = (power_queue.size() != 0) && (zero_dm_queue.size() != 0);
    sample_expected = (total_queue.size() != 0) && (inj_dec_beat.sample == expected_sample);
  end

  // A spectrum leaves only after its sum is known
  a_sum_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_spectrum |-> sum_known);

  // Every data beat leaves with its total added and its share removed
  a_out_sample :
  assert property (@(posedge clk) disable iff (!rst_n) out_data |-> sample_expected);

  // Edge offsets rise across a beat and carry over to the next beat. The
  // fifth edge comes from its own table read, so a wrong index shows here.
  for (genvar prog = 0; prog < NUM_INJ; prog++) begin : g_prog
    for (genvar lane = 0; lane < FE_LANES; lane++) begin : g_edge
      a_edge_rising :
      assert property (@(posedge clk) disable iff (!rst_n)
        data_at[7] |-> offset_s7[prog][lane] <= offset_s7[prog][lane+1]);
    end

    a_edge_carried :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      data_at[7] && (offset_beat_q != '0) |-> offset_s7[prog][0] == offset_top_q[prog]);
  end

  // Handshakes hold their payload
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    nrm_inj_valid && !inj_nrm_ready |=> nrm_inj_valid && $stable(
      nrm_inj_beat
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    inj_dec_valid && !dec_inj_ready |=> inj_dec_valid && $stable(
      inj_dec_beat
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {inj_nrm_ready, inj_dec_valid, inj_ctrl_idle}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !inj_dec_valid);

  // The port refuses a beat only after a cycle in which the entry register
  // held its beat, and the entry holds only while the output waits
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_inj_valid && !inj_nrm_ready |-> $past(
      !rst_n || (entry_valid_q && !entry_ready)
  ));

  a_entry_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q && !entry_ready |-> inj_dec_valid);

  // Entry and skid registers
  a_skid_closed :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !inj_nrm_ready && entry_valid_q);

  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    entry_valid_q && !take |=> entry_valid_q && $stable(
      entry_beat_q
  ));

  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !inj_nrm_ready);

  // Output framing
  a_out_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q == '0) |-> inj_dec_beat.is_desc);

  a_out_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && inj_dec_beat.is_desc |->
      inj_dec_beat.last == (inj_dec_beat.desc.kind != FE_SPECTRUM));

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && (out_left_q != '0) |->
      !inj_dec_beat.is_desc && (inj_dec_beat.last == (out_left_q == OUT_COUNT_W'(1))));

  // Every beat leaves once, in order, with its descriptor untouched
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take |-> expected_valid && (inj_dec_beat.is_desc == expected.is_desc) &&
                 (inj_dec_beat.last == expected.last) && (inj_dec_beat.desc == expected.desc));

  a_desc_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && expected_valid && expected.is_desc |-> inj_dec_beat.sample == expected.sample);

  // Without a program the samples pass unchanged
  a_idle_transparent :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && expected_valid && !programmed_q |-> inj_dec_beat.sample == expected.sample);

  // Credits keep the output FIFO from overflowing
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  // Search clear only when idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> inj_ctrl_idle);

  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) inj_dec_valid && !dec_inj_ready);

  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) nrm_inj_valid && skid_valid_q);

  c_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) in_take && out_take);

  c_removed :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_data && expected_valid && out_zero_dm_q && (out_power_q != 0) &&
      ($signed(
      inj_dec_beat.sample[0]
  ) < $signed(
      expected.sample[0]
  )));

  c_added :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && expected_valid && !expected.is_desc && (inj_dec_beat.sample != expected.sample));

endmodule
