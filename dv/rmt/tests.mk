# Suites of dv/py/rmt_vectors.py, each run on tb_mz_rmt with its own vector file
RMT_SUITES := rmt_qm rmt_lbrm rmt_small rmt_preempt rmt_rate rmt_cbg
RMT_VECTORS := $(BUILD)/vectors/rmt_seed$(SEED)

define RMT_TEST
TESTS += rmt/$(1)
$(1)_BENCH := mz_rmt
$(1)_PRE := $(RMT_VECTORS)/$(1).txt
$(1)_ARGS := +vectors=$(RMT_VECTORS)/$(1).txt
endef

$(foreach suite,$(RMT_SUITES),$(eval $(call RMT_TEST,$(suite))))

# The rate suite runs with every ready held high and checks the cycle counts.
rmt_rate_ARGS += +fast +rate

$(RMT_VECTORS)/%.txt: dv/py/rmt_vectors.py
	@mkdir -p $(RMT_VECTORS)
	python3 dv/py/rmt_vectors.py --suite $* --seed $(SEED) --out $@
