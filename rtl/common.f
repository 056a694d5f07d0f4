+incdir+rtl/include
rtl/common/mz_ram_sp.v
rtl/common/mz_ram_sp_asap7.v
rtl/common/mz_ram_sp_asap7_row.v
rtl/common/mz_ram_1r1w.v
rtl/common/mz_ram_1r1w_asap7.v
rtl/common/mz_ram_1r1w_asap7_row.v
rtl/common/mz_fifo.v
rtl/common/mz_crc.v
rtl/common/mz_cbg_divide.v
