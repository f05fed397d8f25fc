-f rtl/macros/macros.f
rtl/smo_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_seq_pkg.sv
rtl/smo_ram_1r1w.sv
rtl/smo_fifo.sv
rtl/smo_fifo_chk.sv
rtl/smo_cmac_cell.sv
rtl/smo_cmac_tree.sv
rtl/smo_cmac.sv
rtl/smo_cmac_chk.sv
rtl/smo_seq_out.sv
rtl/smo_seq_gram.sv
rtl/smo_seq_prec.sv
rtl/smo_seq_eng.sv
rtl/smo_seq_issue.sv
rtl/smo_seq.sv
rtl/smo_seq_chk.sv
dv/units/seq/tb_seq_ssor.sv
dv/units/seq/tb_smo_seq.sv
