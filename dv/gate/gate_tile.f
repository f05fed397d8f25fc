rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
-f rtl/macros/macros.f
dv/gate/smo_tile_gate.sv
dv/units/tile/tb_smo_tile.sv
