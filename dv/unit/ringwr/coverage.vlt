`verilator_config

// Count the ring writer's own files only. The primitives run here at sizes of
// the full configuration, while their counted lines are judged from the
// small-configuration builds.
coverage_off -file "*rtl/mfrb_fifo.sv"
coverage_off -file "*rtl/mfrb_fifo_ram.sv"
coverage_off -file "*rtl/mfrb_ram_1r1w.sv"
