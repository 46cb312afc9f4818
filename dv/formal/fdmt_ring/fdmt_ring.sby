[tasks]
pass0 prove_task
pass1 prove_task
cover pass0

[options]
prove_task: mode prove
cover: mode cover
cover: depth 48

[engines]
prove_task: abc pdr
cover: smtbmc yices

[script]
pass0: read_slang mfrb_cfg_pkg.sv mfrb_fdmt_tab_pkg.sv mfrb_pkg.sv mfrb_fdmt_off_pkg.sv mfrb_fdmt_off_slot.sv mfrb_fdmt_ring_formal.sv --top mfrb_fdmt_ring_formal -G PASS=0
pass1: read_slang mfrb_cfg_pkg.sv mfrb_fdmt_tab_pkg.sv mfrb_pkg.sv mfrb_fdmt_off_pkg.sv mfrb_fdmt_off_slot.sv mfrb_fdmt_ring_formal.sv --top mfrb_fdmt_ring_formal -G PASS=1
prep -top mfrb_fdmt_ring_formal

[files]
../../../rtl/cfg/small/mfrb_cfg_pkg.sv
../../../rtl/cfg/small/mfrb_fdmt_tab_pkg.sv
../../../rtl/mfrb_pkg.sv
../../../rtl/mfrb_fdmt_off_pkg.sv
../../../rtl/mfrb_fdmt_off_slot.sv
mfrb_fdmt_ring_formal.sv
