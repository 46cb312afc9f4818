// Reset sequence of the unit reset check

localparam int ResetCycles = 8;
localparam int IdleCycles = 100;
localparam int TrafficCycles = 300;

string phase;
bit    checking;
bit    strict;
int    cycle;
int    errors;
int    traffic_unknown;

initial begin
  clk = 1'b0;
  forever #1 clk = !clk;
end

// Check the chosen output bits once they have settled after each rising
// edge. A data bit is checked only while its strobe is 1.
always @(negedge clk) begin
  cycle++;
  if (checking) begin
    for (int index = 0; index < CheckedBits; index++) begin
      if (qualified[index] !== 1'b0 && $isunknown(checked[index])) begin
        if (!strict) begin
          traffic_unknown++;
        end else begin
          if (errors < 20) begin
            $display("FAIL: %s is %b %s, cycle %0d", names[CheckedBits-1-index], checked[index],
                     phase, cycle);
          end
          errors++;
        end
      end
    end
  end
end

// Drive the inputs for one cycle, at random or idle
task automatic run_cycles(input int count, input bit random);
  repeat (count) begin
    @(negedge clk);
    drive_inputs(random);
  end
endtask

// Reset from X, stay idle, drive random inputs, reset again in the middle
initial begin
  $timeformat(-9, 1, " ns", 0);
  errors = 0;
  cycle = 0;
  traffic_unknown = 0;
  checking = 1'b0;
  strict = 1'b1;
  rst_n = 1'bx;
  #3.3 rst_n = 1'b0;
  drive_inputs(1'b0);
  phase = "in the first reset";
  $display("gate_unit: %0d output bits checked, reset asserted from X at %0t", CheckedBits, $time);
  @(negedge clk);
  checking = 1'b1;
  run_cycles(ResetCycles, 1'b0);
  #0.3 rst_n = 1'b1;

  phase = "after the first reset";
  run_cycles(IdleCycles, 1'b0);

  // Random inputs need not follow the unit's protocols, so unknown outputs
  // are counted here and not failed
  phase  = "with random inputs";
  strict = 1'b0;
  run_cycles(TrafficCycles, 1'b1);
  #0.4 rst_n = 1'b0;
  strict = 1'b1;
  phase  = "in the second reset";
  $display("gate_unit: reset asserted after random inputs at %0t, %0d unknown output bits seen",
           $time, traffic_unknown);
  run_cycles(ResetCycles, 1'b0);
  #0.3 rst_n = 1'b1;

  phase = "after the second reset";
  run_cycles(IdleCycles, 1'b0);

  if (errors != 0) begin
    $fatal(1, "FAIL gate_unit: %0d unknown output bits in or after reset", errors);
  end
  $display("PASS gate_unit");
  $finish;
end
