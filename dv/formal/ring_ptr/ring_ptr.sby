[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mfrb_ring_track.sv mfrb_ring_ptr_formal.sv --top mfrb_ring_ptr_formal
prep -top mfrb_ring_ptr_formal

[files]
../../../rtl/mfrb_ring_track.sv
mfrb_ring_ptr_formal.sv
