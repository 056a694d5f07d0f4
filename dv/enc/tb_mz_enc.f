-f rtl/common.f
-f rtl/dl/mz_enc.f
-f dv/common/checkers.f
-f rtl/dl/mz_enc_checkers.f
dv/enc/tb_mz_enc.sv
