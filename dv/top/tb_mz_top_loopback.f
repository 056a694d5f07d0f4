+incdir+rtl/include
+incdir+dv/top
+define+MZ_LOOPBACK
dv/top/mz_top_ifs.sv
dv/top/mz_top_pkg.sv
dv/top/mz_top_checker.sv
dv/top/mz_top_loopback.sv
dv/top/tb_mz_ldpc_top.sv
dv/top/tb_mz_top_loopback.sv
