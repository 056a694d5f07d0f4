rtl/dl/mz_enc_checker.sv
