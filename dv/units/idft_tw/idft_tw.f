rtl/smo_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_idft_tw_pkg.sv
rtl/smo_idft_tw.sv
rtl/smo_idft_phase.sv
rtl/smo_idft_tw_chk.sv
rtl/smo_idft_phase_chk.sv
dv/units/idft_tw/tb_smo_idft_tw.sv
dv/model/smo_arith.c
dv/model/smo_tp_model.c
