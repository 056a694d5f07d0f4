+incdir+rtl/include
rtl/common/mz_ram_1r1w.v
rtl/common/mz_ram_1r1w_asap7.v
rtl/common/mz_ram_1r1w_asap7_row.v
rtl/common/mz_ram_sp.v
rtl/common/mz_ram_sp_asap7.v
rtl/common/mz_ram_sp_asap7_row.v
rtl/common/mz_crc.v
rtl/dec/mz_dec_shifter.v
rtl/dec/mz_dec_cnu.v
rtl/dec/mz_dec_popcount.v
rtl/dec/mz_dec_hbpack.v
rtl/dec/mz_dec_soft.v
rtl/dec/mz_ddp.v
rtl/dec/mz_dec_wrseq.v
rtl/dec/mz_dec_setup.v
rtl/dec/mz_dec_count.v
rtl/dec/mz_dct_ed.v
rtl/dec/mz_dec_sboard.v
rtl/dec/mz_dct.v
rtl/dec/mz_dec_engine.v
rtl/dec/mz_dec_edgegen.v
