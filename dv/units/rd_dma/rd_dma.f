rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_rd_dma_pkg.sv
-f rtl/macros/macros.f
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_rd_dma_plan.sv
rtl/smo_rd_dma_issue.sv
rtl/smo_rd_dma_rob.sv
rtl/smo_rd_dma.sv
rtl/smo_rd_dma_chk.sv
dv/units/rd_dma/tb_smo_rd_dma.sv
