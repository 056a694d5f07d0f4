+incdir+rtl/include
rtl/dl/mz_enc_rot.v
rtl/dl/mz_enc_seq.v
rtl/dl/mz_enc_shift.v
rtl/dl/mz_enc_cols.v
rtl/dl/mz_enc_core.v
rtl/dl/mz_enc_crc.v
rtl/dl/mz_enc_pack.v
rtl/dl/mz_enc_load.v
rtl/dl/mz_enc_rd.v
rtl/dl/mz_enc_jobs.v
rtl/dl/mz_enc.v
