rtl/smo_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_chk_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_jobq_pkg.sv
rtl/smo_ldl_pkg.sv
rtl/smo_ssor_pkg.sv
rtl/smo_rd_dma_pkg.sv
rtl/smo_seq_pkg.sv
rtl/smo_wr_dma_pkg.sv
rtl/smo_idft_tw_pkg.sv
rtl/smo_idft_plans_pkg.sv
rtl/smo_idft_pkg.sv
rtl/smo_rst_sync.sv
rtl/smo_rst_stage.sv
rtl/smo_ram_1r1w.sv
rtl/smo_ram_1rw.sv
rtl/smo_fifo.sv
rtl/smo_skid.sv
rtl/smo_cmac.sv
rtl/smo_cmac_cell.sv
rtl/smo_cmac_tree.sv
rtl/smo_demap.sv
rtl/smo_idft_rd.sv
rtl/smo_idft.sv
rtl/smo_idft_phase.sv
rtl/smo_idft_tw.sv
rtl/smo_jobq.sv
rtl/smo_jobq_cpl.sv
rtl/smo_jobq_gen.sv
rtl/smo_jobq_regs.sv
rtl/smo_jobq_val.sv
rtl/smo_jobq_val_desc.sv
rtl/smo_jobq_val_group.sv
rtl/smo_jobq_val_walk.sv
rtl/smo_ldl.sv
rtl/smo_ldl_cmac.sv
rtl/smo_ldl_fadd.sv
rtl/smo_ldl_fmul.sv
rtl/smo_ldl_gram.sv
rtl/smo_ldl_lanes.sv
rtl/smo_ldl_out.sv
rtl/smo_ldl_prog.sv
rtl/smo_ldl_recip.sv
rtl/smo_ldl_service.sv
rtl/smo_ldl_table.sv
rtl/smo_ldl_whiten.sv
rtl/smo_ldl_ctrl.sv
rtl/smo_ldl_clamp.sv
rtl/smo_rd_dma.sv
rtl/smo_rd_dma_issue.sv
rtl/smo_rd_dma_plan.sv
rtl/smo_rd_dma_rob.sv
rtl/smo_seq.sv
rtl/smo_seq_out.sv
rtl/smo_seq_gram.sv
rtl/smo_seq_prec.sv
rtl/smo_seq_eng.sv
rtl/smo_seq_issue.sv
rtl/smo_sinr_tp.sv
rtl/smo_sinr.sv
rtl/smo_stat_mux.sv
rtl/smo_ssor_prog.sv
rtl/smo_ssor_sprog.sv
rtl/smo_ssor_load.sv
rtl/smo_ssor_issue.sv
rtl/smo_ssor_fmt.sv
rtl/smo_ssor_scalar.sv
rtl/smo_ssor_out.sv
rtl/smo_ssor.sv
rtl/smo_tile.sv
rtl/smo_wr_dma.sv
rtl/smo_wr_dma_out.sv
rtl/smo_wr_dma_pack.sv
rtl/smo_wr_dma_tp.sv
rtl/smo_prec_norm.sv
rtl/smo_prec_grid.sv
rtl/smo_prec.sv
rtl/smo_top.sv
rtl/smo_cmac_chk.sv
rtl/smo_demap_chk.sv
rtl/smo_idft_chk.sv
rtl/smo_idft_phase_chk.sv
rtl/smo_idft_tw_chk.sv
rtl/smo_fifo_chk.sv
rtl/smo_jobq_chk.sv
rtl/smo_ldl_chk.sv
rtl/smo_rd_dma_chk.sv
rtl/smo_prec_chk.sv
rtl/smo_seq_chk.sv
rtl/smo_sinr_chk.sv
rtl/smo_sinr_tp_chk.sv
rtl/smo_stat_mux_chk.sv
rtl/smo_ssor_chk.sv
rtl/smo_tile_chk.sv
rtl/smo_wr_dma_chk.sv
rtl/smo_top_chk.sv
