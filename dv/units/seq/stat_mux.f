rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_stat_mux.sv
rtl/smo_stat_mux_chk.sv
dv/units/seq/tb_smo_stat_mux.sv
