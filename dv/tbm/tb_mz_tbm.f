+incdir+rtl/include
-f rtl/common.f
rtl/ul/mz_tbm.v
rtl/ul/mz_tbm_cbp.v
rtl/ul/mz_tbm_k0.v
rtl/ul/mz_tbm_gfmul.v
rtl/ul/mz_tbm_tbcrc.v
rtl/ul/mz_tbm_cbg.v
rtl/ul/mz_tbm_cbg_merge.v
rtl/ul/mz_tbm_groups.v
-f dv/common/checkers.f
rtl/ul/mz_tbm_checker.sv
dv/tbm/tb_mz_tbm.sv
