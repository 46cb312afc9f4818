rtl/mfrb_ram_sp.sv
rtl/mfrb_ram_1r1w.sv
rtl/mfrb_fifo.sv
rtl/mfrb_fifo_ram.sv
rtl/mfrb_ingest_fifo.sv
rtl/chk/mfrb_fifo_chk.sv
rtl/chk/mfrb_ram_chk.sv
rtl/chk/mfrb_ingest_fifo_chk.sv
rtl/chk/mfrb_prim_bind.sv
dv/unit/ingest/mfrb_ingest_tb_pkg.sv
dv/unit/ingest/mfrb_ingest_fifo_env.sv
dv/unit/ingest/mfrb_ingest_fifo_tb.sv
