rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_skid.sv
rtl/smo_tile.sv
rtl/smo_tile_chk.sv
dv/units/tile/tb_smo_tile.sv
