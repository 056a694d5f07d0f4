dv/common/asap7_macro_models.v
+define+MZ_GLS
+incdir+rtl/include
+incdir+dv/top
dv/top/mz_top_ifs.sv
dv/top/mz_top_pkg.sv
dv/top/mz_top_checker.sv
dv/top/mz_top_binds.sv
dv/top/mz_enc_monitor.sv
dv/gls/mz_ldpc_top.sv
dv/gls/mz_reset_exit_checker.sv
dv/gls/mz_gls_binds.sv
dv/top/tb_mz_ldpc_top.sv
