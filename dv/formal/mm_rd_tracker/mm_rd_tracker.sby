[options]
mode prove

[engines]
abc pdr

[script]
read_slang mfrb_fifo.sv mfrb_mm_rd_tracker.sv mfrb_mm_rd_tracker_formal.sv --top mfrb_mm_rd_tracker_formal
prep -top mfrb_mm_rd_tracker_formal

[files]
../../../rtl/mfrb_fifo.sv
../../../rtl/mfrb_mm_rd_tracker.sv
mfrb_mm_rd_tracker_formal.sv
