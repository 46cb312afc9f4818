// Control unit corner cases

module mfrb_ctrl_corner_tb;

  import mfrb_pkg::*;
  import mfrb_reg_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 4 * IN_FIFO_DEPTH + 1024 + 64;
  localparam int unsigned RETIRE_WAIT = 64;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  logic                                          clk;
  logic                                          rst_n;
  string                                         test_name;
  int unsigned                                   errors;

  // APB4
  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic        [REG_ADDR_W-1:0]                  paddr;
  logic        [          31:0]                  pwdata;
  logic        [           3:0]                  pstrb;
  logic        [          31:0]                  prdata;
  logic                                          pready;
  logic                                          pslverr;
  logic                                          irq;

  // Broadcasts
  logic                                          ctrl_all_halt;
  logic                                          ctrl_all_clear;
  cfg_commit_t                                   ctrl_all_commit;
  bank_info_t  [ NUM_BANKS-1:0]                  ctrl_all_bank_info;
  mem_cfg_t                                      ctrl_all_mem_cfg;

  // Ingest
  logic                                          ctrl_ing_enable;
  logic        [     GAP_W-1:0]                  ctrl_ing_lag_limit;
  logic                                          ctrl_ing_commit_hold;
  logic                                          ing_ctrl_commit_ack;
  logic        [     SEQ_W-1:0]                  ing_ctrl_newest_seq;
  logic        [ NUM_BEAMS-1:0]                  ing_ctrl_started;
  logic                                          ctrl_ing_hwm_clear;
  logic        [           7:0]                  ctrl_ing_beam_sel;

  // Front end and memory manager
  logic        [          31:0]                  ctrl_rfi_seed;
  ring_state_t [ NUM_BEAMS-1:0][ NUM_PASSES-1:0] ring_state;
  logic        [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] ctrl_mm_weight;
  mm_status_t                                    mm_status;

  // Bank choice of one sample
  logic                                          choice_enable;
  logic        [     SEQ_W-1:0]                  choice_seq;
  logic        [    BANK_W-1:0]                  choice_bank;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mfrb_ctrl u_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .s_axis_tvalid        (1'b0),
    .s_axis_tready        (1'b0),
    .s_axis_tlast         (1'b0),
    .m_axis_tvalid        (1'b0),
    .m_axis_tready        (1'b0),
    .m_axis_tlast         (1'b0),
    .ctrl_all_halt        (ctrl_all_halt),
    .ctrl_all_clear       (ctrl_all_clear),
    .ctrl_all_commit      (ctrl_all_commit),
    .ctrl_all_bank_info   (ctrl_all_bank_info),
    .ctrl_all_mem_cfg     (ctrl_all_mem_cfg),
    .ctrl_ing_enable      (ctrl_ing_enable),
    .ctrl_ing_lag_limit   (ctrl_ing_lag_limit),
    .ctrl_ing_commit_hold (ctrl_ing_commit_hold),
    .ing_ctrl_commit_ack  (ing_ctrl_commit_ack),
    .ing_ctrl_newest_seq  (ing_ctrl_newest_seq),
    .ing_ctrl_newest_valid(1'b1),
    .ing_ctrl_started     (ing_ctrl_started),
    .ing_ctrl_lost        ('0),
    .ing_ctrl_event       ('0),
    .ing_ctrl_fifo_level  ('0),
    .ing_ctrl_fifo_hwm    ('0),
    .ctrl_ing_hwm_clear   (ctrl_ing_hwm_clear),
    .ctrl_ing_beam_sel    (ctrl_ing_beam_sel),
    .ing_ctrl_beam_exp    ('0),
    .ing_ctrl_beam_started(1'b0),
    .ing_ctrl_beam_lost   (1'b0),
    .ing_ctrl_beam_held   (1'b0),
    .ing_ctrl_idle        (1'b1),
    .ctrl_rfi_seed        (ctrl_rfi_seed),
    .rfi_ctrl_idle        (1'b1),
    .nrm_ctrl_idle        (1'b1),
    .inj_ctrl_idle        (1'b1),
    .dec_ctrl_idle        (1'b1),
    .rw_ctrl_idle         (1'b1),
    .rw_ctrl_overrun      (1'b0),
    .rw_all_ring_state    (ring_state),
    .ctrl_mm_weight       (ctrl_mm_weight),
    .mm_ctrl_status       (mm_status),
    .mm_ctrl_rd_err       (1'b0),
    .mm_ctrl_wr_err       (1'b0),
    .be_ctrl_event        ('0),
    .be_ctrl_oldest_valid (1'b0),
    .be_ctrl_oldest_seq   ('0),
    .be_ctrl_idle         (1'b1),
    .out_ctrl_idle        (1'b1),
    .dma_ctrl_fill        ('0)
  );

  mfrb_bank_sel u_bank_sel (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_enable_s0 (choice_enable),
    .sel_seq_s0    (choice_seq),
    .ctrl_bank_info(ctrl_all_bank_info),
    .sel_bank_s1   (choice_bank)
  );

  // Ingest acknowledges a held commit at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ctrl_commit_ack <= 1'b0;
    end else begin
      ing_ctrl_commit_ack <= ctrl_ing_commit_hold;
    end
  end

  task automatic fail(input string message);
    $display("ctrl_corner: error at %0t: %s", $time, message);
    errors++;
  endtask

  task automatic apb_write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [NUM_BANKS-1:0] valid_banks();
    logic [NUM_BANKS-1:0] banks;
    for (int bank = 0; bank < NUM_BANKS; bank++) banks[bank] = ctrl_all_bank_info[bank].valid;
    return banks;
  endfunction

  // Move the pass-0 durable position of every beam
  task automatic set_durable(input logic [NUM_BEAMS-1:0][SEQ_W-1:0] position);
    @(negedge clk);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      for (int pass = 0; pass < NUM_PASSES; pass++) begin
        ring_state[beam][pass].durable = position[beam];
        ring_state[beam][pass].valid_from = '0;
      end
    end
    ing_ctrl_newest_seq = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (position[beam] > ing_ctrl_newest_seq) ing_ctrl_newest_seq = position[beam];
    end
  endtask

  task automatic commit_at(input logic [SEQ_W-1:0] effective);
    apb_write(REG_COMMIT_SEQ_LO, effective[31:0]);
    apb_write(REG_COMMIT_SEQ_HI, 32'(effective[SEQ_W-1:32]));
    apb_write(REG_COMMIT, 32'h1);
    repeat (16) @(negedge clk);
  endtask

  // Wait for the banks, or report what they are after the wait
  task automatic expect_banks(input logic [NUM_BANKS-1:0] expected, input string label);
    int unsigned cycles;
    cycles = 0;
    while (valid_banks() != expected && cycles < RETIRE_WAIT) begin
      @(negedge clk);
      cycles++;
    end
    $display("ctrl_corner: %s: valid banks %b after %0d cycles, expected %b", label, valid_banks(),
             cycles, expected);
    if (valid_banks() != expected)
      fail($sformatf("%s: valid banks %b, expected %b", label, valid_banks(), expected));
  endtask

  // Start the given beams, commit one set and let every live beam pass it,
  // the laggard last
  task automatic retire_run(input logic [NUM_BEAMS-1:0] live, input int unsigned laggard,
                            input string label);
    logic [NUM_BEAMS-1:0][SEQ_W-1:0] position;
    logic [SEQ_W-1:0] effective;

    // Start from a hard reset with the beams live
    @(negedge clk);
    rst_n = 1'b0;
    ing_ctrl_started = '0;
    position = '0;
    set_durable(position);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ing_ctrl_started = live;
    for (int beam = 0; beam < NUM_BEAMS; beam++) position[beam] = SEQ_W'(100 + 10 * beam);
    position[laggard] = SEQ_W'(90);
    set_durable(position);
    repeat (SETTLE_CYCLES) @(negedge clk);
    expect_banks(4'b0001, {label, ", after reset"});

    // Commit a set beyond every sample
    effective = SEQ_W'(1000);
    commit_at(effective);
    expect_banks(4'b0011, {label, ", after the commit"});

    // Keep bank 0 while the laggard is still before the set
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (beam != laggard) position[beam] = SEQ_W'(1200 + beam);
    end
    set_durable(position);
    repeat (RETIRE_WAIT) @(negedge clk);
    expect_banks(4'b0011, {label, ", laggard still before the set"});

    // Free bank 0 once the laggard has passed it
    position[laggard] = SEQ_W'(1100);
    set_durable(position);
    expect_banks(4'b0010, {label, ", every beam past the set"});
  endtask

  task automatic test_bank_retire();
    retire_run(4'b1111, NUM_BEAMS - 1, "all beams, last beam lags");
    retire_run(4'b1111, 0, "all beams, first beam lags");
    retire_run(4'b1000, NUM_BEAMS - 1, "last beam alone");
    retire_run(4'b0110, 2, "middle beams, beam 2 lags");
  endtask

  // Check the outcome of the last commit in COMMIT_STATUS
  task automatic expect_commit(input logic refused, input logic [1:0] reason, input string label);
    logic [31:0] status;
    apb_read(REG_COMMIT_STATUS, status);
    $display("ctrl_corner: %s: COMMIT_STATUS 0x%03h", label, status);
    if (status[0] != refused || (refused && status[2:1] != reason)) begin
      fail($sformatf(
           "%s: COMMIT_STATUS 0x%03h, expected refused %0d reason %0d",
           label,
           status,
           refused,
           reason
           ));
    end
  endtask

  // Check the bank that the shared selector picks for one sample
  task automatic expect_choice(input logic [SEQ_W-1:0] sample, input logic [BANK_W-1:0] bank,
                               input string label);
    @(negedge clk);
    choice_enable = 1'b1;
    choice_seq = sample;
    @(negedge clk);
    choice_enable = 1'b0;
    $display("ctrl_corner: %s: sample 0x%012h takes bank %0d", label, sample, choice_bank);
    if (choice_bank != bank) begin
      fail($sformatf(
           "%s: sample 0x%012h takes bank %0d, expected %0d", label, sample, choice_bank, bank));
    end
  endtask

  // Beams numbered just below 2^48 commit across the wrap after a hard reset
  // and after a search reset
  task automatic test_reset_wrap();
    logic [NUM_BEAMS-1:0][SEQ_W-1:0] position;
    logic [31:0] value;
    logic [SEQ_W-1:0] early;

    // Start every beam 1,000 samples below the wrap
    @(negedge clk);
    rst_n = 1'b0;
    ing_ctrl_started = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) position[beam] = SEQ_LAST - SEQ_W'(999 - beam);
    set_durable(position);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ing_ctrl_started = '1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    expect_banks(4'b0001, "after the hard reset");
    apb_read(REG_COMMIT_STATUS, value);
    if (value != 32'h100)
      fail($sformatf("COMMIT_STATUS 0x%03h after reset, expected 0x100", value));
    apb_read(REG_BANK_EFF_BASE, value);
    if (value != '0) fail($sformatf("BANK_EFF_LO[0] 0x%08h after reset, expected 0", value));
    apb_read(REG_BANK_EFF_BASE + REG_ADDR_W'(4), value);
    if (value != '0) fail($sformatf("BANK_EFF_HI[0] 0x%08h after reset, expected 0", value));

    // Refuse a set that is not beyond the newest ingested sample
    commit_at(SEQ_LAST - SEQ_W'(1999));
    expect_commit(1'b1, 2'd1, "commit at 2^48 - 2000");
    expect_banks(4'b0001, "after the refusal");

    // Accept a set before the wrap, above the set loaded by the reset
    early = SEQ_LAST - SEQ_W'(599);
    commit_at(early);
    expect_commit(1'b0, 2'd0, "commit at 2^48 - 600");
    expect_banks(4'b0011, "after the commit before the wrap");
    expect_choice(early - SEQ_W'(100), 2'd0, "before the first committed set");
    expect_choice(early, 2'd1, "at the first committed set");
    expect_choice(SEQ_W'(5), 2'd1, "past the wrap");
    expect_choice(SEQ_W'(1) << (SEQ_W - 1), 2'd0, "half the range from the committed set");

    // Refuse a set that is not beyond the newest committed set
    commit_at(early);
    expect_commit(1'b1, 2'd2, "second commit at 2^48 - 600");

    // Accept a set past the wrap
    commit_at(SEQ_W'(1));
    expect_commit(1'b0, 2'd0, "commit at 1");
    expect_banks(4'b0111, "after the commit past the wrap");
    expect_choice(SEQ_W'(0), 2'd1, "sample 0");
    expect_choice(SEQ_W'(1), 2'd2, "sample 1");

    // Free the set loaded by the reset once every beam has passed the next set
    for (int beam = 0; beam < NUM_BEAMS; beam++) position[beam] = SEQ_LAST - SEQ_W'(499 - beam);
    set_durable(position);
    expect_banks(4'b0110, "every beam past 2^48 - 600");
    expect_choice(early - SEQ_W'(100), 2'd1, "before every set once bank 0 is free");

    // Take bank 0 as an ordinary set
    commit_at(SEQ_W'(100));
    expect_commit(1'b0, 2'd0, "commit at 100");
    expect_banks(4'b0111, "after the commit into bank 0");
    expect_choice(SEQ_W'(50), 2'd2, "between the sets past the wrap");
    expect_choice(SEQ_W'(100), 2'd0, "at the set in bank 0");
    apb_read(REG_BANK_EFF_BASE, value);
    if (value != 32'd100) fail($sformatf("BANK_EFF_LO[0] %0d, expected 100", value));

    // Load bank 0 again by a search reset and commit before the wrap
    apb_write(REG_CONTROL, 32'h2);
    repeat (16) @(negedge clk);
    expect_banks(4'b0001, "after the search reset");
    apb_read(REG_COMMIT_STATUS, value);
    if (value != 32'h100) begin
      fail($sformatf("COMMIT_STATUS 0x%03h after the search reset, expected 0x100", value));
    end
    commit_at(SEQ_LAST - SEQ_W'(399));
    expect_commit(1'b0, 2'd0, "commit at 2^48 - 400 after the search reset");
    expect_banks(4'b0011, "after the commit that follows the search reset");
    expect_choice(SEQ_LAST - SEQ_W'(499), 2'd0, "before the set after the search reset");
    expect_choice(SEQ_LAST - SEQ_W'(399), 2'd1, "at the set after the search reset");
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    ing_ctrl_started = '0;
    ing_ctrl_newest_seq = '0;
    ring_state = '0;
    mm_status = '0;
    mm_status.idle = 1'b1;
    choice_enable = 1'b0;
    choice_seq = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("ctrl_corner: test %s", test_name);

    case (test_name)
      "bank_retire": test_bank_retire();
      "reset_wrap":  test_reset_wrap();
      default: begin
        $display("FAIL ctrl_corner_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    if (errors != 0) begin
      $display("FAIL ctrl_corner_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS ctrl_corner_%s", test_name);
    $finish;
  end

endmodule
