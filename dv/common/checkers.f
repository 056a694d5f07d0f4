dv/common/mz_check_pkg.sv
dv/common/mz_fifo_checker.sv
dv/common/mz_ram_sp_checker.sv
dv/common/mz_ram_1r1w_checker.sv
dv/common/mz_crc_checker.sv
dv/common/mz_common_binds.sv
dv/common/mz_cbg_divide_checker.sv
