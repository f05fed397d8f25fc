rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_idft_tw_pkg.sv
rtl/smo_idft_plans_pkg.sv
rtl/smo_idft_pkg.sv
rtl/smo_cmac_cell.sv
rtl/smo_cmac_tree.sv
rtl/smo_cmac.sv
rtl/smo_cmac_chk.sv
rtl/smo_idft_tw.sv
rtl/smo_idft_phase.sv
rtl/smo_idft_phase_chk.sv
rtl/smo_idft_tw_chk.sv
rtl/smo_skid.sv
rtl/smo_idft_rd.sv
rtl/smo_idft.sv
rtl/smo_idft_chk.sv
dv/units/idft/tb_smo_idft.sv
dv/model/smo_arith.c
dv/model/smo_tp_model.c
dv/units/idft/idft_model.c
