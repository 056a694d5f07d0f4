# Encoder tests as name:LANES, or name:LANES:SUITE to run the vectors of another suite. Each suite
# draws its jobs and expected code words from py3gpp at build time.
ENC_TESTS := enc_basic:384 enc_sizes:384 enc_zc_bg1:384 enc_zc_bg2:384 enc_preempt:384 \
  enc_preempt_small:384 enc_abort:384 enc_abort_preempted:384 enc_rd_err:384 enc_cbg:384 enc_lanes96:96 \
  enc_lanes192:192 enc_zc_bg1_lanes96:96:enc_zc_bg1 enc_zc_bg2_lanes192:192:enc_zc_bg2 enc_rate:384 \
  enc_rate96:96:enc_rate enc_random_state:384:enc_basic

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

# Every register of the encoder starts from a random value, so nothing may rely on initial values.
enc_random_state_ARGS += $(call SIM_RANDOM_STATE,$(SEED),mz_enc)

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

# Line coverage of the encoder by Verilator, over the tests at 384 lanes and the lane tests at 96
# and 192. The annotated sources land in $(ENC_COVERAGE)/annotated. The lines of the sequencer's
# constant functions run only at elaboration and count as never reached.
ENC_COVERAGE := $(BUILD)/enc_coverage
ENC_COVERAGE_RUNS := enc_basic:384 enc_sizes:384 enc_zc_bg1:384 enc_zc_bg2:384 enc_preempt:384 \
  enc_preempt_small:384 enc_abort:384 enc_abort_preempted:384 enc_rd_err:384 enc_lanes96:96 \
  enc_zc_bg1:96 enc_lanes192:192 enc_zc_bg2:192

.PHONY: enc-coverage
enc-coverage: $(foreach run,$(ENC_COVERAGE_RUNS),$(ENC_VECTORS)/$(call enc_field,$(run),1).txt)
	@rm -rf $(ENC_COVERAGE) && mkdir -p $(ENC_COVERAGE)
	@for lanes in 384 96 192; do \
	  $(call logged,verilator --binary --timing --coverage-line --assert -Wno-fatal -Wno-lint \
	    -Wno-style --Mdir $(ENC_COVERAGE)/obj$$lanes -GLANES=$$lanes -f rtl/common.f -f rtl/dl/mz_enc.f \
	    -f dv/common/checkers.f -f rtl/dl/mz_enc_checkers.f dv/enc/tb_mz_enc.sv \
	    --top-module tb_mz_enc -o tb_mz_enc,$(ENC_COVERAGE)/build$$lanes.log,enc-coverage build) || exit 1; \
	done
	@for run in $(ENC_COVERAGE_RUNS); do \
	  suite=$${run%%:*}; lanes=$${run##*:}; \
	  $(ENC_COVERAGE)/obj$$lanes/tb_mz_enc +vectors=$(ENC_VECTORS)/$$suite.txt +suite=$$suite \
	    +verilator+coverage+file+$(ENC_COVERAGE)/$$suite.$$lanes.dat > $(ENC_COVERAGE)/$$suite.$$lanes.log 2>&1; \
	  grep -q '^PASS' $(ENC_COVERAGE)/$$suite.$$lanes.log || { tail -5 $(ENC_COVERAGE)/$$suite.$$lanes.log; \
	    echo "FAIL enc-coverage $$suite at $$lanes lanes"; exit 1; }; \
	done
	@verilator_coverage --write $(ENC_COVERAGE)/merged.dat $(ENC_COVERAGE)/*.*.dat
	@verilator_coverage --annotate $(ENC_COVERAGE)/annotated --annotate-all --annotate-min 1 \
	  $(ENC_COVERAGE)/merged.dat > /dev/null
	@for file in $(ENC_COVERAGE)/annotated/mz_enc*.v; do \
	  echo "$$(basename $$file): $$(grep -cE '^%0+ ' $$file) of $$(grep -cE '^[ %][0-9]+ ' $$file) lines never reached"; \
	done
