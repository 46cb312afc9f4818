`verilator_config

// Testbench processes sample and update their models in order within one edge
lint_off -rule BLKSEQ -file "*dv/unit/prim/*"

// Random reset edges fall between clock edges by design
lint_off -rule ZERODLY -file "*dv/unit/prim/*"

// The testbench samples the resets on the clock to score them
lint_off -rule SYNCASYNCNET -file "*" -match "*mfrb_prim_tb*"
