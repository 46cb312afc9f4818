`verilator_config

// Checker shadow models keep dynamic arrays, which take no nonblocking assignment
lint_off -rule BLKSEQ -file "*rtl/chk/*"

// Checkers clear their shadow state and disable their properties with the same reset
lint_off -rule SYNCASYNCNET -file "*rtl/chk/*"

// Shared and configuration package constants serve every unit, and a build need not use each one
lint_off -rule UNUSEDPARAM -file "*rtl/mfrb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*"

// APB byte lanes inside a word select nothing, because every register is 32 bits wide
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_ctrl.sv" -match "*'paddr'[1:0]*"

// APB protection is ignored, as the interface specification states
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'pprot'*"

// Client and record ports of the units that join later are tied off at the top for now
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'mm_cli_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'out_*_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'ctrl_all_mem_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'fdmt_trl_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'fdmt_ctrl_block*"

// Checkers take whole records and ports and look at some fields only
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*"
