rtl/dec/mz_dct_checker.sv
rtl/dec/mz_dct_ed_checker.sv
rtl/dec/mz_ddp_checker.sv
rtl/dec/mz_dec_wrseq_checker.sv
rtl/dec/mz_dec_soft_checker.sv
