-f rtl/smo_precoder.f
-f rtl/macros/macros.f
+incdir+dv/tb
dv/model/smo_model_dpi.sv
dv/model/smo_mem.c
dv/model/smo_arith.c
dv/model/smo_model.c
dv/model/smo_ssor_model.c
dv/model/smo_tp_model.c
dv/model/smo_prec_model.c
dv/tb/smo_tb_axi_if.sv
dv/tb/smo_tb_axil_if.sv
dv/tb/smo_tb_axi_chk.sv
dv/tb/smo_tb_pkg.sv
dv/tb/smo_tb_cover_units.sv
dv/tb/tb_top.sv
