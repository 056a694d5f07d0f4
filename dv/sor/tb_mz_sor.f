+incdir+rtl/include
-f rtl/common.f
rtl/ul/mz_rrc_rot.v
rtl/ul/mz_sor.v
rtl/ul/mz_sor_walk.v
rtl/common/mz_lane_buf.v
rtl/common/mz_run_rot.v
rtl/ul/mz_sor_tps.v
rtl/ul/mz_sor_pack.v
-f dv/common/checkers.f
rtl/ul/mz_sor_checker.sv
dv/sor/tb_mz_sor.sv
