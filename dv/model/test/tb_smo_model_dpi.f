dv/model/smo_model_dpi.sv
dv/model/test/tb_smo_model_dpi.sv
dv/model/smo_mem.c
dv/model/smo_arith.c
dv/model/smo_model.c
dv/model/smo_ssor_model.c
dv/model/smo_tp_model.c
