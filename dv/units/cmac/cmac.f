rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_cmac_cell.sv
rtl/smo_cmac_tree.sv
rtl/smo_cmac.sv
rtl/smo_cmac_chk.sv
dv/units/cmac/tb_smo_cmac.sv
