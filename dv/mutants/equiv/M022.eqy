# M022: reset value of s2_first_q in the FDMT block scheduler

[gold]
read_slang {root}/rtl/cfg/small/mfrb_cfg_pkg.sv {root}/rtl/cfg/small/mfrb_fdmt_tab_pkg.sv {root}/rtl/mfrb_pkg.sv {root}/rtl/mfrb_bank_sel.sv {root}/rtl/mfrb_fdmt_sched.sv --top mfrb_fdmt_sched
prep -top mfrb_fdmt_sched
memory_map
setattr -set init 1'0 w:s1_valid_q w:s2_valid_q
opt_clean

[gate]
read_slang {root}/rtl/cfg/small/mfrb_cfg_pkg.sv {root}/rtl/cfg/small/mfrb_fdmt_tab_pkg.sv {root}/rtl/mfrb_pkg.sv {root}/rtl/mfrb_bank_sel.sv {gate}/rtl/mfrb_fdmt_sched.sv --top mfrb_fdmt_sched
prep -top mfrb_fdmt_sched
memory_map
setattr -set init 1'0 w:s1_valid_q w:s2_valid_q
opt_clean

# The stage valid flops start at their reset value, and they and the mutated
# flop stay inside one partition, so that the proof sees that a stage-2 block
# always loaded s2_first_q. The bank selector's enable is s2_valid_q under
# another name and must not become a free input of that partition.
[match *]
gold-nomatch s1_valid_q
gold-nomatch s2_valid_q
gold-nomatch s2_first_q
gold-nomatch u_bank_sel.sel_enable_s0
gate-nomatch s1_valid_q
gate-nomatch s2_valid_q
gate-nomatch s2_first_q
gate-nomatch u_bank_sel.sel_enable_s0

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices

# Keep the bits of each ring, durable block table and bank record in one
# partition. eqy otherwise gives every bit a partition and a Yosys run of its
# own, about 3,100 runs, which made this the longest item of the mutant
# stage. Larger partitions have fewer cut points, so each proof is no weaker.
[collect *]
group *.ring
group *.durable_block
group u_bank_sel.ctrl_bank_info
