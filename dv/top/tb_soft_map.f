+incdir+rtl/include
dv/top/mz_top_ifs.sv
dv/top/mz_top_pkg.sv
dv/top/tb_soft_map.sv
