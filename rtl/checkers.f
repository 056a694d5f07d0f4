-f dv/common/checkers.f
-f rtl/dec/mz_dec_checkers.f
rtl/ul/mz_jfe_checker.sv
rtl/ul/mz_jfe_check_checker.sv
rtl/ul/mz_tbm_checker.sv
rtl/ul/mz_opk_checker.sv
rtl/ul/mz_dsp_checker.sv
rtl/ul/mz_rrc_checker.sv
rtl/ul/mz_sor_checker.sv
rtl/ul/mz_hcb_checker.sv
rtl/ul/mz_dma_checker.sv
-f rtl/dl/mz_enc_checkers.f
rtl/dl/mz_rmt_checker.sv
rtl/top/mz_ldpc_top_checker.sv
