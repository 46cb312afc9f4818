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

// The ring writer only writes and the input reader only reads, so their other client ports stay open
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'mm_cli_rd_*'[0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'mm_cli_rd_data'[513:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'mm_cli_wr_*'[1]*"

// The scheduler's block-start strobe and block record serve the FDMT unit testbench, and control counts only completions
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'fdmt_ctrl_block_start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'fdmt_ctrl_block'*"

// CNT_BLOCKS counts FDMT blocks, so the trial unit's own block strobe serves only its testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/mfrb_top.sv" -match "*'trl_ctrl_block_done'*"

// Checkers take whole records and ports and look at some fields only
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*"

// The RAM wrappers state their read latency for the bound checker and their users
lint_off -rule UNUSEDPARAM -file "*rtl/mfrb_ram_*.sv" -match "*'READ_LATENCY'*"
