-f rtl/common.f
-f dv/common/checkers.f
dv/common/tb_mz_cbg_divide.sv
