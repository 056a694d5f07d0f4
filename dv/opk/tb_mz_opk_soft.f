+incdir+rtl/include
-f rtl/common.f
rtl/ul/mz_opk.v
rtl/ul/mz_opk_ctx.v
rtl/ul/mz_opk_pack.v
rtl/ul/mz_opk_wbt.v
-f dv/common/checkers.f
rtl/ul/mz_opk_checker.sv
dv/opk/tb_mz_opk_soft.sv
