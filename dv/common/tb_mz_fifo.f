-f rtl/common.f
dv/common/asap7_macro_models.v
-f dv/common/checkers.f
dv/common/fifo_agent.sv
dv/common/tb_mz_fifo.sv
