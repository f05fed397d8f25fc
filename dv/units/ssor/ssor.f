rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_ldl_pkg.sv
rtl/smo_ssor_pkg.sv
rtl/smo_cmac.sv
rtl/smo_cmac_cell.sv
rtl/smo_cmac_tree.sv
rtl/smo_cmac_chk.sv
rtl/smo_ssor_prog.sv
rtl/smo_ssor_sprog.sv
rtl/smo_ssor_load.sv
rtl/smo_ssor_issue.sv
rtl/smo_ssor_fmt.sv
rtl/smo_ssor_scalar.sv
rtl/smo_ssor_out.sv
rtl/smo_ssor.sv
rtl/smo_ssor_chk.sv
dv/units/ssor/tb_ssor.sv
dv/units/ssor/ssor_scalar_model.c
