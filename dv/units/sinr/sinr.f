rtl/smo_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_ldl_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_fifo_chk.sv
rtl/smo_ldl_fadd.sv
rtl/smo_sinr_tp.sv
rtl/smo_sinr.sv
rtl/smo_sinr_chk.sv
rtl/smo_sinr_tp_chk.sv
dv/units/sinr/tb_smo_sinr.sv
dv/units/sinr/sinr_model.c
dv/units/sinr/sinr_tp_model.c
dv/model/smo_arith.c
dv/model/smo_tp_model.c
