+incdir+rtl/include
rtl/common/mz_cbg_divide.v
rtl/ul/mz_jfe_check.v
dv/common/mz_check_pkg.sv
dv/common/mz_cbg_divide_checker.sv
rtl/ul/mz_jfe_check_checker.sv
dv/jfe/tb_mz_jfe_check.sv
