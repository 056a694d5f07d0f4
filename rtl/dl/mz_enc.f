+incdir+rtl/include
rtl/dl/mz_enc.v
