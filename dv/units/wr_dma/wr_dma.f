rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_wr_dma_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_skid.sv
rtl/smo_wr_dma_pack.sv
rtl/smo_wr_dma_out.sv
rtl/smo_wr_dma_tp.sv
rtl/smo_wr_dma.sv
rtl/smo_wr_dma_chk.sv
rtl/smo_fifo_chk.sv
dv/units/wr_dma/tb_smo_wr_dma.sv
