`verilator_config

// Testbench processes sample and update their models in order within one edge
lint_off -rule BLKSEQ -file "*dv/unit/ingest/*"

// Stimulus changes between clock edges by design
lint_off -rule ZERODLY -file "*dv/unit/ingest/*"

// The scoreboards sample the reset on the clock to score the first cycles
lint_off -rule SYNCASYNCNET -file "*" -match "*mfrb_ingest_fifo_tb*"
