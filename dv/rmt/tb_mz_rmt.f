+incdir+rtl/include
-f rtl/common.f
rtl/ul/mz_tbm_k0.v
rtl/dl/mz_rmt.v
rtl/dl/mz_rmt_walk.v
rtl/dl/mz_rmt_out.v
-f dv/common/checkers.f
rtl/dl/mz_rmt_checker.sv
dv/rmt/tb_mz_rmt.sv
