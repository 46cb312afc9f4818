[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang mfrb_ring_track.sv mfrb_ring_ptr_formal.sv --top mfrb_ring_ptr_formal
prep -top mfrb_ring_ptr_formal

[files]
../../../rtl/mfrb_ring_track.sv
mfrb_ring_ptr_formal.sv
