// Saturating counter testbench

module mfrb_counter_tb;

  localparam int unsigned WIDE_W = 32;
  localparam int unsigned WIDE_INC_W = 11;
  localparam int unsigned NARROW_W = 10;
  localparam int unsigned NARROW_INC_W = 4;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned HOLD_CYCLES = 5000;
  localparam longint unsigned WIDE_MAX = (64'd1 << WIDE_W) - 1;
  localparam longint unsigned NARROW_MAX = (64'd1 << NARROW_W) - 1;

  logic                               clk;
  logic                               rst_n;
  logic                               wide_clear;
  logic            [  WIDE_INC_W-1:0] wide_increment;
  logic            [      WIDE_W-1:0] wide_value;
  logic                               narrow_clear;
  logic            [NARROW_INC_W-1:0] narrow_increment;
  logic            [    NARROW_W-1:0] narrow_value;

  longint unsigned                    wide_expected;
  longint unsigned                    narrow_expected;
  longint unsigned                    cycle_count;
  int unsigned                        check_errors;
  int unsigned                        step_errors;
  int unsigned                        wide_saturated_cycles;
  int unsigned                        narrow_saturated_cycles;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Counters under test
  mfrb_ctrl_counter #(
    .COUNT_W(WIDE_W),
    .INC_W  (WIDE_INC_W)
  ) u_wide (
    .clk          (clk),
    .rst_n        (rst_n),
    .cnt_clear    (wide_clear),
    .cnt_increment(wide_increment),
    .cnt_value    (wide_value)
  );

  mfrb_ctrl_counter #(
    .COUNT_W(NARROW_W),
    .INC_W  (NARROW_INC_W)
  ) u_narrow (
    .clk          (clk),
    .rst_n        (rst_n),
    .cnt_clear    (narrow_clear),
    .cnt_increment(narrow_increment),
    .cnt_value    (narrow_value)
  );

  function automatic longint unsigned saturate(longint unsigned sum, longint unsigned limit);
    return sum > limit ? limit : sum;
  endfunction

  // Reference of the register rule: a clear restarts from the increment of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_expected   <= 0;
      narrow_expected <= 0;
    end else begin
      wide_expected <= saturate(
          (wide_clear ? 64'd0 : wide_expected) + 64'(wide_increment), WIDE_MAX
      );
      narrow_expected <= saturate(
          (narrow_clear ? 64'd0 : narrow_expected) + 64'(narrow_increment), NARROW_MAX
      );
    end
  end

  // Compare after every edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle_count++;
      if (64'(wide_value) != wide_expected) begin
        check_errors++;
        if (check_errors <= 10) begin
          $display("counter: ERROR wide counter %0d, expected %0d at cycle %0d", wide_value,
                   wide_expected, cycle_count);
        end
      end
      if (64'(narrow_value) != narrow_expected) begin
        check_errors++;
        if (check_errors <= 10) begin
          $display("counter: ERROR narrow counter %0d, expected %0d at cycle %0d", narrow_value,
                   narrow_expected, cycle_count);
        end
      end
      if (wide_expected == WIDE_MAX) wide_saturated_cycles++;
      if (narrow_expected == NARROW_MAX) narrow_saturated_cycles++;
    end
  end

  task automatic drive(input logic wide_clr, input longint unsigned wide_inc,
                       input logic narrow_clr, input longint unsigned narrow_inc);
    @(posedge clk);
    #1;
    wide_clear       = wide_clr;
    wide_increment   = WIDE_INC_W'(wide_inc);
    narrow_clear     = narrow_clr;
    narrow_increment = NARROW_INC_W'(narrow_inc);
  endtask

  task automatic idle_inputs();
    drive(1'b0, 0, 1'b0, 0);
  endtask

  // Mostly small steps, now and then the largest one
  function automatic longint unsigned random_step(int unsigned bits);
    int unsigned pick = $urandom_range(99);
    if (pick < 10) return (64'd1 << bits) - 1;
    if (pick < 40) return 0;
    return 64'($urandom_range(3));
  endfunction

  initial begin
    check_errors = 0;
    step_errors = 0;
    cycle_count = 0;
    wide_saturated_cycles = 0;
    narrow_saturated_cycles = 0;
    wide_clear = 1'b0;
    wide_increment = '0;
    narrow_clear = 1'b0;
    narrow_increment = '0;

    // Reset from the random initial state
    $display("counter: reset");
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (wide_value != '0 || narrow_value != '0) begin
      $display("counter: ERROR values %0d and %0d in reset", wide_value, narrow_value);
      step_errors++;
    end
    rst_n = 1'b1;

    // Random events and clears
    $display("counter: %0d cycles of random events and clears", RANDOM_CYCLES);
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      drive($urandom_range(99) == 0, random_step(WIDE_INC_W), $urandom_range(199) == 0, random_step(
            NARROW_INC_W));
    end

    // Climb to the maximum with the largest step, the narrow counter with single steps
    idle_inputs();
    drive(1'b1, 0, 1'b1, 0);
    $display("counter: climbing to 0x%08x in steps of %0d", WIDE_MAX, (1 << WIDE_INC_W) - 1);
    while (wide_expected + 2 * ((64'd1 << WIDE_INC_W) - 1) < WIDE_MAX) begin
      drive(1'b0, (64'd1 << WIDE_INC_W) - 1, 1'b0, narrow_expected < NARROW_MAX - 2 ? 1 : 0);
      if ((cycle_count & 64'hF_FFFF) == 0) begin
        $display("counter: cycle %0d, wide counter at 0x%08x", cycle_count, wide_value);
      end
    end

    // Cross the maximum by one step from below, then push at it
    idle_inputs();
    $display("counter: wide counter 0x%08x, narrow %0d before the last steps", wide_value,
             narrow_value);
    drive(1'b0, WIDE_MAX - wide_expected - 1, 1'b0, 1);
    drive(1'b0, 1, 1'b0, 1);
    drive(1'b0, 1, 1'b0, 1);
    for (int unsigned i = 0; i < HOLD_CYCLES; i++) begin
      drive(1'b0, random_step(WIDE_INC_W), 1'b0, random_step(NARROW_INC_W));
    end
    idle_inputs();
    repeat (2) @(posedge clk);
    #1;
    if (wide_value != WIDE_W'(WIDE_MAX) || narrow_value != NARROW_W'(NARROW_MAX)) begin
      $display("counter: ERROR not held at the maximum: %0d and %0d", wide_value, narrow_value);
      step_errors++;
    end
    $display("counter: held at 0x%08x and 0x%03x for %0d and %0d cycles", wide_value, narrow_value,
             wide_saturated_cycles, narrow_saturated_cycles);

    // Clear a saturated counter with an event in the same cycle, then alone
    $display("counter: clear with an event in the same cycle");
    drive(1'b1, 1, 1'b1, 1);
    idle_inputs();
    #1;
    if (wide_value != 1 || narrow_value != 1) begin
      $display("counter: ERROR clear with one event gives %0d and %0d, expected 1", wide_value,
               narrow_value);
      step_errors++;
    end
    drive(1'b1, 0, 1'b1, 0);
    idle_inputs();
    #1;
    if (wide_value != 0 || narrow_value != 0) begin
      $display("counter: ERROR clear gives %0d and %0d", wide_value, narrow_value);
      step_errors++;
    end

    // Asynchronous reset in mid-count
    drive(1'b0, 5, 1'b0, 5);
    drive(1'b0, 5, 1'b0, 5);
    #2;
    rst_n = 1'b0;
    #1;
    if (wide_value != 0 || narrow_value != 0) begin
      $display("counter: ERROR reset in mid-count leaves %0d and %0d", wide_value, narrow_value);
      step_errors++;
    end
    idle_inputs();
    rst_n = 1'b1;
    repeat (4) idle_inputs();

    if (wide_saturated_cycles < HOLD_CYCLES || narrow_saturated_cycles < HOLD_CYCLES) begin
      $display("counter: ERROR the maximum was held for only %0d and %0d cycles",
               wide_saturated_cycles, narrow_saturated_cycles);
      step_errors++;
    end
    $display("counter: %0d cycles checked, %0d errors", cycle_count, check_errors + step_errors);
    if (check_errors + step_errors == 0) $display("counter: PASS");
    else $display("counter: FAIL");
    $finish;
  end

endmodule
