+incdir+rtl/include
+incdir+rtl/common
-f rtl/mz_dec_engine.f
rtl/common/mz_fifo.v
rtl/ul/mz_jfe.v
rtl/ul/mz_jfe_regs.v
rtl/common/mz_cbg_divide.v
rtl/ul/mz_jfe_check.v
rtl/ul/mz_tbm.v
rtl/ul/mz_tbm_cbp.v
rtl/ul/mz_tbm_k0.v
rtl/ul/mz_tbm_gfmul.v
rtl/ul/mz_tbm_tbcrc.v
rtl/ul/mz_tbm_cbg.v
rtl/ul/mz_tbm_cbg_merge.v
rtl/ul/mz_tbm_groups.v
rtl/ul/mz_opk.v
rtl/ul/mz_opk_ctx.v
rtl/ul/mz_opk_pack.v
rtl/ul/mz_opk_wbt.v
rtl/ul/mz_dsp.v
rtl/ul/mz_dsp_ing.v
rtl/ul/mz_dsp_pool.v
rtl/ul/mz_dsp_sch.v
rtl/ul/mz_rrc.v
rtl/ul/mz_rrc_tps.v
rtl/ul/mz_rrc_rot.v
rtl/ul/mz_rrc_walk.v
rtl/ul/mz_rrc_pack.v
rtl/ul/mz_sor.v
rtl/ul/mz_sor_walk.v
rtl/common/mz_lane_buf.v
rtl/common/mz_run_rot.v
rtl/ul/mz_sor_tps.v
rtl/ul/mz_sor_pack.v
rtl/ul/mz_hcb.v
rtl/ul/mz_hcb_pf.v
rtl/ul/mz_hcb_wb.v
rtl/ul/mz_dma.v
rtl/ul/mz_dma_rd.v
rtl/ul/mz_dma_wr.v
rtl/ul/mz_dma_hz.v
rtl/ul/mz_dma_split.v
rtl/ul/mz_dma_skid.v
-f rtl/dl/mz_enc.f
rtl/dl/mz_rmt.v
rtl/dl/mz_rmt_walk.v
rtl/dl/mz_rmt_out.v
rtl/top/mz_ldpc_top.v
