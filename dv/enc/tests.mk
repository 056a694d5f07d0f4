# Encoder tests as name:LANES, or name:LANES:SUITE to run the vectors of another suite. Each suite
# draws its jobs and expected code words from py3gpp at build time.
ENC_TESTS := enc_basic:384 enc_sizes:384 enc_zc_bg1:384 enc_zc_bg2:384 enc_preempt:384 \
  enc_abort:384 enc_abort_preempted:384 enc_rd_err:384 enc_lanes96:96 enc_lanes192:192 \
  enc_zc_bg1_lanes96:96:enc_zc_bg1 enc_zc_bg2_lanes192:192:enc_zc_bg2 enc_rate:384 \
  enc_rate96:96:enc_rate

ENC_VECTORS := $(BUILD)/enc_tb/seed$(SEED)

enc_field = $(word $(2),$(subst :, ,$(1)))
enc_suite = $(or $(call enc_field,$(1),3),$(call enc_field,$(1),1))

define ENC_TEST
TESTS += enc/$(call enc_field,$(1),1)
$(call enc_field,$(1),1)_BENCH := mz_enc
$(call enc_field,$(1),1)_PRE := $(ENC_VECTORS)/$(call enc_suite,$(1)).txt
$(call enc_field,$(1),1)_ARGS := +vectors=$(ENC_VECTORS)/$(call enc_suite,$(1)).txt \
  +suite=$(call enc_field,$(1),1) -G LANES=$(call enc_field,$(1),2)
endef

$(foreach test,$(ENC_TESTS),$(eval $(call ENC_TEST,$(test))))

$(ENC_VECTORS)/%.txt: dv/py/enc_vectors.py
	@mkdir -p $(ENC_VECTORS)
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/py/enc_vectors.py --suite $* --seed $(SEED) --out $@

# Encoder throughput for BG1 at Zc = 384, at 384 and 96 lanes
.PHONY: enc-throughput
enc-throughput: sim-enc_rate sim-enc_rate96
	@grep -h '^PERF' $(BUILD)/sim/enc_rate.log $(BUILD)/sim/enc_rate96.log

# Every encoder test
.PHONY: enc-tests
enc-tests: $(addprefix sim-,$(foreach test,$(ENC_TESTS),$(call enc_field,$(test),1)))
