-f rtl/mz_dec_engine.f
dv/common/mz_check_pkg.sv
-f rtl/dec/mz_dec_checkers.f
dv/common/asap7_macro_models.v
dv/engine/tb_eng_input_buffer.sv
dv/engine/mz_dec_engine_checker.sv
dv/engine/tb_mz_dec_engine.sv
