-f rtl/macros/macros.f
rtl/smo_chk_pkg.sv
rtl/smo_ram_1r1w.sv
rtl/smo_ram_1rw.sv
rtl/smo_rst_sync.sv
rtl/smo_skid.sv
rtl/smo_fifo.sv
rtl/smo_fifo_chk.sv
dv/units/common/tb_smo_fifo.sv
dv/units/common/tb_smo_ram.sv
dv/units/common/tb_smo_rst_sync.sv
