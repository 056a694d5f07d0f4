TESTS += common/mz_ram common/mz_ram_macros common/mz_fifo common/mz_fifo_macros common/mz_crc \
  common/mz_cbg_divide

mz_ram_macros_BENCH := mz_ram
mz_ram_macros_ARGS := +define+MZ_ASAP7_MACROS

mz_fifo_ARGS := $(call SIM_RANDOM_STATE,$(SEED),mz_fifo)
mz_fifo_macros_BENCH := mz_fifo
mz_fifo_macros_ARGS := +define+MZ_ASAP7_MACROS $(call SIM_RANDOM_STATE,$(SEED),mz_fifo)

CRC_KAT := $(BUILD)/vectors/crc_kat_seed$(SEED).txt
mz_crc_PRE := $(CRC_KAT)
mz_crc_ARGS := +crc_kat=$(CRC_KAT) $(call SIM_RANDOM_STATE,$(SEED),mz_crc)

$(CRC_KAT): dv/py/crc_kat.py | $(BUILD)/vectors
	python3 dv/py/crc_kat.py --seed $(SEED) --out $@
