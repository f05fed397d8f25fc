# Job accounting of smo_wr_dma with four writes outstanding at most and 8-bit
# beats, the packer and the writer cut out: a full proof by k-induction and a
# cover run
[tasks]
accounting_prove
accounting_cover

[options]
accounting_prove: mode prove
accounting_prove: depth 6
accounting_cover: mode cover
accounting_cover: depth 16
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 resize_pkg.py smo_pkg.sv small/smo_pkg.sv SMO_AXI_MAX_WRITES=4 SMO_AXI_DATA_W=8
read_slang --top smo_wr_dma_formal --blackboxed-module smo_wr_dma_pack --blackboxed-module smo_wr_dma_out --blackboxed-module smo_wr_dma_tp small/smo_pkg.sv smo_wr_dma_pkg.sv smo_wr_dma_formal.sv smo_wr_dma.sv smo_wr_dma_pack.sv smo_wr_dma_out.sv smo_wr_dma_tp.sv smo_skid.sv smo_fifo.sv smo_ram_1r1w.sv
cutpoint -blackbox
prep -top smo_wr_dma_formal

[files]
dv/formal/resize_pkg.py
rtl/smo_pkg.sv
rtl/smo_wr_dma_pkg.sv
dv/formal/wr_dma/smo_wr_dma_formal.sv
rtl/smo_wr_dma.sv
rtl/smo_wr_dma_pack.sv
rtl/smo_wr_dma_out.sv
rtl/smo_wr_dma_tp.sv
rtl/smo_skid.sv
rtl/smo_fifo.sv
rtl/smo_ram_1r1w.sv
