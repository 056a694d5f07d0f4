-f rtl/mz_ldpc_top.f
-f rtl/checkers.f
+incdir+rtl/include
+incdir+dv/top
dv/top/mz_top_ifs.sv
dv/top/mz_top_pkg.sv
dv/dma/tb_mz_dma.sv
