# Encoder suites as name:LANES. Each draws its jobs and expected code words from py3gpp at build time.
ENC_SUITES := enc_basic:384 enc_sizes:384 enc_preempt:384 enc_abort:384 enc_abort_preempted:384 enc_rd_err:384 \
  enc_lanes96:96 enc_lanes192:192 enc_rate:384 enc_rate96:96

ENC_VECTORS := $(BUILD)/enc_tb/seed$(SEED)

enc_field = $(word $(2),$(subst :, ,$(1)))

define ENC_TEST
TESTS += enc/$(call enc_field,$(1),1)
$(call enc_field,$(1),1)_BENCH := mz_enc
$(call enc_field,$(1),1)_PRE := $(ENC_VECTORS)/$(call enc_field,$(1),1).txt
$(call enc_field,$(1),1)_ARGS := +vectors=$(ENC_VECTORS)/$(call enc_field,$(1),1).txt \
  +suite=$(call enc_field,$(1),1) -G LANES=$(call enc_field,$(1),2)
endef

$(foreach suite,$(ENC_SUITES),$(eval $(call ENC_TEST,$(suite))))

$(ENC_VECTORS)/%.txt: dv/py/enc_vectors.py
	@mkdir -p $(ENC_VECTORS)
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/py/enc_vectors.py --suite $* --seed $(SEED) --out $@

# Encoder throughput for BG1 at Zc = 384, at 384 and 96 lanes
.PHONY: enc-throughput
enc-throughput: sim-enc_rate sim-enc_rate96
	@grep -h '^PERF' $(BUILD)/sim/enc_rate.log $(BUILD)/sim/enc_rate96.log
