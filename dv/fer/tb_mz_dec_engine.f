-f dv/engine/tb_mz_dec_engine.f
