rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_ldl_pkg.sv
rtl/smo_rst_stage.sv
rtl/smo_ldl_table.sv
rtl/smo_ldl_fmul.sv
rtl/smo_ldl_fadd.sv
rtl/smo_ldl_cmac.sv
rtl/smo_ldl_recip.sv
rtl/smo_ldl_prog.sv
rtl/smo_ldl_gram.sv
rtl/smo_ldl_lanes.sv
rtl/smo_ldl_whiten.sv
rtl/smo_ldl_ctrl.sv
rtl/smo_ldl_clamp.sv
rtl/smo_ldl_service.sv
rtl/smo_ldl_out.sv
rtl/smo_ldl.sv
rtl/smo_ldl_chk.sv
dv/units/ldl/tb_ldl.sv
dv/units/ldl/ldl_model.c
dv/units/ldl/ldl_tp_model.c
dv/model/smo_arith.c
