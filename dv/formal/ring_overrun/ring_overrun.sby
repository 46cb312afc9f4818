[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mfrb_ring_track.sv mfrb_ring_overrun_formal.sv --top mfrb_ring_overrun_formal
prep -top mfrb_ring_overrun_formal

[files]
../../../rtl/mfrb_ring_track.sv
mfrb_ring_overrun_formal.sv
