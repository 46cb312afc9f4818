`verilator_config

// The checker indexes its per-client write queues with the 6-bit AXI ID, whose
// upper bits are zero for a client write, so the truncation loses nothing
lint_off -rule WIDTHTRUNC -file "*rtl/chk/mfrb_mm_chk.sv"
