[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mfrb_fifo.sv mfrb_mm_rd_tracker.sv mfrb_mm_rd_progress_formal.sv --top mfrb_mm_rd_progress_formal
prep -top mfrb_mm_rd_progress_formal

[files]
../../../rtl/mfrb_fifo.sv
../../../rtl/mfrb_mm_rd_tracker.sv
mfrb_mm_rd_progress_formal.sv
