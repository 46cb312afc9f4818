rtl/mfrb_rst_sync.sv
rtl/mfrb_ram_sp.sv
rtl/mfrb_ram_1r1w.sv
rtl/mfrb_fifo.sv
rtl/mfrb_fifo_ram.sv
rtl/chk/mfrb_fifo_chk.sv
rtl/chk/mfrb_ram_chk.sv
dv/unit/prim/mfrb_prim_tb_pkg.sv
dv/unit/prim/mfrb_prim_fifo_env.sv
dv/unit/prim/mfrb_prim_ram_env.sv
rtl/chk/mfrb_prim_bind.sv
dv/unit/prim/mfrb_prim_tb.sv
