-f rtl/common.f
dv/common/asap7_macro_models.v
-f dv/common/checkers.f
dv/common/ram_sp_agent.sv
dv/common/ram_1r1w_agent.sv
dv/common/tb_mz_ram.sv
