rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_ldl_pkg.sv
-f rtl/macros/macros.f
dv/gate/smo_prec_gate.sv
dv/units/prec/tb_smo_prec.sv
dv/model/smo_arith.c
dv/units/prec/prec_model.c
