-f rtl/mz_ldpc_top.f
dv/common/asap7_macro_models.v
-f rtl/checkers.f
+incdir+rtl/include
+incdir+dv/top
dv/top/mz_top_ifs.sv
dv/top/mz_top_pkg.sv
dv/top/mz_top_checker.sv
dv/top/mz_top_binds.sv
dv/top/mz_top_cover.sv
dv/top/tb_mz_ldpc_top.sv
