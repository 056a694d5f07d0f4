+incdir+rtl/include
rtl/ul/mz_jfe_check.v
dv/common/mz_check_pkg.sv
rtl/ul/mz_jfe_check_checker.sv
dv/jfe/tb_mz_jfe_check.sv
