// Control checker

module mfrb_ctrl_chk
  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 psel,
  input logic                                 penable,
  input logic                                 pwrite,
  input logic        [            31:0]       pwdata,
  input logic        [  REG_ADDR_W-1:0]       paddr,
  input logic        [             3:0]       pstrb,
  input logic                                 pready,
  input logic        [  REG_ADDR_W-1:0]       word_addr,
  input logic                                 apb_setup,
  input logic        [            31:0]       read_data_d,
  input logic                                 sr_busy,
  input logic                                 s_axis_tvalid,
  input logic                                 sr_quiet,
  input logic                                 s_axis_tready,
  input logic                                 s_axis_tlast,
  input mem_cfg_t                             mem_cfg_q,
  input mem_cfg_t                             ctrl_all_mem_cfg,
  input logic                                 ctrl_all_halt,
  input logic                                 ctrl_all_clear,
  input cfg_commit_t                          ctrl_all_commit,
  input bank_info_t  [   NUM_BANKS-1:0]       ctrl_all_bank_info,
  input logic                                 ctrl_ing_commit_hold,
  input logic                                 ing_ctrl_newest_valid,
  input logic        [       SEQ_W-1:0]       ing_ctrl_newest_seq,
  input logic                                 irq,
  input logic        [            31:0]       event_q,
  input logic        [            31:0]       irq_enable_q,
  input logic        [NUM_COUNTERS-1:0][31:0] counter_value,
  input logic        [NUM_COUNTERS-1:0]       counter_clear
);

  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS:0] valid_count;
  logic ranks_unique;
  logic ranks_ordered;
  logic reset_sets_oldest;
  logic booted_q;
  logic release_access;
  logic busy_read;
  logic packet_open_q;
  logic reset_write;
  logic reset_busy_q;
  logic history_q;
  logic irq_expected_q;
  logic [NUM_COUNTERS-1:0][31:0] counter_prev_q;
  logic [NUM_COUNTERS-1:0] clear_prev_q;

  // Summarize the bank table
  always_comb begin
    valid_count = '0;
    ranks_unique = 1'b1;
    ranks_ordered = 1'b1;
    reset_sets_oldest = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_valid[bank] = ctrl_all_bank_info[bank].valid;
      if (ctrl_all_bank_info[bank].reset_loaded && (!bank_valid[bank] ||
          ctrl_all_bank_info[bank].rank != '0 || ctrl_all_bank_info[bank].eff != '0)) begin
        reset_sets_oldest = 1'b0;
      end
      valid_count = valid_count + (NUM_BANKS + 1)'(bank_valid[bank]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (bank != other && bank_valid[bank] && bank_valid[other]) begin
          if (ctrl_all_bank_info[bank].rank == ctrl_all_bank_info[other].rank) begin
            ranks_unique = 1'b0;
          end
          if (!ctrl_all_bank_info[bank].reset_loaded &&
              ctrl_all_bank_info[bank].rank < ctrl_all_bank_info[other].rank && !seq_before(
                  ctrl_all_bank_info[bank].eff, ctrl_all_bank_info[other].eff
              )) begin
            ranks_ordered = 1'b0;
          end
        end
      end
    end
  end

  // APB completes without wait states
  apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

  // A release write is taken in its access cycle
  // The count goes out in that cycle, because the cut-out unit registers it
  // and a released slot is free from the next cycle. An access cycle in reset
  // writes nothing, so the check is off there.
  assign release_access = psel && penable && pwrite && (word_addr == REG_CUTOUT_RELEASE) &&
                          pstrb[0];

  release_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_access |-> ctrl_all_mem_cfg.cutout_release == pwdata[7:0]);

  release_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_access |=> mem_cfg_q.cutout_release == $past(
      pwdata[7:0]
  ));

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !release_access |-> ctrl_all_mem_cfg.cutout_release == mem_cfg_q.cutout_release);

  // Valid banks have distinct ranks, and committed sets are ordered by effective sample
  banks_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_unique);
  banks_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_ordered);
  // A set loaded by a reset is valid, oldest and reads effective sample 0
  banks_reset_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) reset_sets_oldest);
  banks_rank_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_count <= (NUM_BANKS + 1)'(NUM_BANKS));

  // Some bank is valid from the first broadcast on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      booted_q <= 1'b0;
    end else if (ctrl_all_commit.valid) begin
      booted_q <= 1'b1;
    end
  end

  banks_present :
  assert property (@(posedge clk) disable iff (!rst_n) booted_q |-> valid_count != '0);

  // An accepted commit lies beyond the newest ingested sample
  commit_beyond_ingest :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_commit.valid && $past(
      ctrl_ing_commit_hold
  ) && ing_ctrl_newest_valid |-> seq_before(
      ing_ctrl_newest_seq, ctrl_all_bank_info[ctrl_all_commit.bank].eff
  ));

  // The clear happens only under halt
  clear_under_halt :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_clear |-> ctrl_all_halt);

  // Follow CONTROL.SEARCH_RESET from the APB writes and the clear
  assign reset_write = psel && penable && pwrite && pstrb[0] && pwdata[1] &&
                       ({paddr[REG_ADDR_W-1:2], 2'b00} == REG_CONTROL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_busy_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      reset_busy_q <= 1'b0;
    end else if (reset_write) begin
      reset_busy_q <= 1'b1;
    end
  end

  intake_busy_bit :
  assert property (@(posedge clk) disable iff (!rst_n) sr_busy == reset_busy_q);

  // Follow the open packet on s_axis
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      packet_open_q <= !s_axis_tlast;
    end
  end

  // Once the block is quiet under halt it stays quiet until the clear,
  // because the clear follows a fixed number of quiet cycles
  quiet_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_halt && !ctrl_all_clear && sr_quiet |=> sr_quiet);

  // Keep intake shut in the cycle after SEARCH_RESET reads 1
  // Only a packet that was open when the reset started may still be taken.
  // The second form also covers the cycles in which nothing reads CONTROL.
  assign busy_read = apb_setup && (word_addr == REG_CONTROL) && read_data_d[1];

  intake_after_busy_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_read |=> !s_axis_tready || packet_open_q);

  intake_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_busy_q |=> !s_axis_tready || packet_open_q);

  // Keep the previous cycle for the register checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= 1'b0;
      irq_expected_q <= 1'b0;
      counter_prev_q <= '0;
      clear_prev_q <= '0;
    end else begin
      history_q <= 1'b1;
      irq_expected_q <= |(event_q & irq_enable_q);
      counter_prev_q <= counter_value;
      clear_prev_q <= counter_clear;
    end
  end

  // The interrupt follows the enabled events one cycle later
  irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) history_q |-> irq == irq_expected_q);

  // Unused event positions stay clear
  events_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((event_q | irq_enable_q) & ~EVT_IMPLEMENTED) == '0);

  // Counters only grow until cleared, and stop at the top
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    counter_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
      history_q && !clear_prev_q[index] |->
        counter_value[index] >= counter_prev_q[index]);

    counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
      history_q && !clear_prev_q[index] && (counter_prev_q[index] == '1) |->
        counter_value[index] == '1);
  end

endmodule
