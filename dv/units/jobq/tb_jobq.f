rtl/smo_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_jobq_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_jobq_regs.sv
rtl/smo_jobq_val.sv
rtl/smo_jobq_val_desc.sv
rtl/smo_jobq_val_group.sv
rtl/smo_jobq_val_walk.sv
rtl/smo_jobq_gen.sv
rtl/smo_jobq_cpl.sv
rtl/smo_jobq.sv
rtl/smo_jobq_chk.sv
dv/model/smo_model_dpi.sv
dv/units/jobq/smo_jobq_tb_pkg.sv
+incdir+dv/units/jobq
dv/units/jobq/tb_jobq.sv
dv/model/smo_mem.c
dv/model/smo_arith.c
dv/model/smo_model.c
dv/model/smo_ssor_model.c
dv/model/smo_tp_model.c
dv/model/smo_prec_absent.c
