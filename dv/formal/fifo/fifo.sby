# smo_fifo at both storage kinds and smo_skid: full proofs by k-induction, and
# cover runs that show each tracked case can be reached
[tasks]
flops_depth1_prove flops_depth1 prove
flops_depth1_cover flops_depth1 cover
flops_depth4_prove flops_depth4 prove
flops_depth4_cover flops_depth4 cover
flops_depth5_prove flops_depth5 prove
flops_depth5_cover flops_depth5 cover
ram_depth96_prove ram_depth96 prove
ram_depth96_cover ram_depth96 cover
skid_prove skid prove
skid_cover skid cover

[options]
prove: mode prove
prove: depth 8
ram_depth96_prove: depth 8
cover: mode cover
cover: depth 16
ram_depth96_cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
flops_depth1: read_slang --top smo_fifo_formal -G WIDTH=8 -G DEPTH=1 smo_fifo_formal.sv smo_fifo.sv
flops_depth4: read_slang --top smo_fifo_formal -G WIDTH=8 -G DEPTH=4 smo_fifo_formal.sv smo_fifo.sv
flops_depth5: read_slang --top smo_fifo_formal -G WIDTH=8 -G DEPTH=5 smo_fifo_formal.sv smo_fifo.sv
ram_depth96: read_slang --top smo_fifo_formal -G WIDTH=46 -G DEPTH=96 -G HEAD_LATENCY=1 smo_fifo_formal.sv smo_fifo.sv smo_ram_1r1w.sv fakeregfile_32x46.sv
skid: read_slang --top smo_fifo_formal -G WIDTH=8 -G DEPTH=2 -G SKID=1 smo_fifo_formal.sv smo_skid.sv
prep -top smo_fifo_formal

[files]
dv/formal/fifo/smo_fifo_formal.sv
dv/formal/fifo/fakeregfile_32x46.sv
rtl/smo_fifo.sv
rtl/smo_skid.sv
rtl/smo_ram_1r1w.sv
