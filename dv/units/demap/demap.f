rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_demap.sv
rtl/smo_demap_chk.sv
dv/units/demap/tb_smo_demap.sv
dv/model/smo_arith.c
dv/model/smo_tp_model.c
dv/units/demap/demap_model.c
