# smo_rd_dma_rob with 8 buffer slots, 4 read IDs, 8-bit beats and a 4-entry
# request list: a full proof by k-induction and a cover run
[tasks]
rob_prove
rob_cover

[options]
rob_prove: mode prove
rob_prove: depth 3
rob_cover: mode cover
rob_cover: depth 20
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 resize_pkg.py smo_pkg.sv small/smo_pkg.sv SMO_ROB_BEATS=8 SMO_AXI_DATA_W=8 SMO_AXI_ID_W=2 SMO_AXI_READ_IDS=4
exec -expect-return 0 -- python3 resize_pkg.py smo_rd_dma_pkg.sv small/smo_rd_dma_pkg.sv RD_META_DEPTH=4
read_slang --top smo_rd_dma_rob_formal small/smo_pkg.sv small/smo_rd_dma_pkg.sv smo_rd_dma_rob_formal.sv smo_rd_dma_rob.sv smo_fifo.sv smo_ram_1r1w.sv
prep -top smo_rd_dma_rob_formal

[files]
dv/formal/resize_pkg.py
rtl/smo_pkg.sv
rtl/smo_rd_dma_pkg.sv
dv/formal/rd_dma/smo_rd_dma_rob_formal.sv
rtl/smo_rd_dma_rob.sv
rtl/smo_fifo.sv
rtl/smo_ram_1r1w.sv
