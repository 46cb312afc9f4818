`verilator_config

// Count the RTL only. Line counters in the bound checkers and the testbench
// sources cost run time and are never judged.
coverage_off -file "*rtl/chk/mfrb_*_chk.sv"
coverage_off -file "*dv/*"
