rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_ldl_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_prec_norm.sv
rtl/smo_prec_grid.sv
rtl/smo_prec.sv
rtl/smo_prec_chk.sv
dv/units/prec/tb_smo_prec.sv
dv/model/smo_arith.c
dv/units/prec/prec_model.c
