TOP_VECTORS := $(BUILD)/vectors/top
TOP_MODEL = dv/model/mz_model.c dv/model/mz_dpi.c $(TOP_MODEL_EXTRA)
TOP_MODEL_EXTRA :=
TOP_ARGS = $(TOP_MODEL) +VEC=$(TOP_VECTORS) +BG_TABLES=$(TOP_VECTORS)/bg_tables.txt

# One job writes the vectors of every top test of make test, the mixes and the codewords with a wrong
# CRC included. make -j starts a test whose prerequisite is still being made only on its next pass over
# the goals, after every other test has started, so no top test of CI may wait on a second vector job.
# The mix and CRC markers are touched after done, so that their own rules find them up to date.
top_ci_mix_seeds = $(sort $(foreach test,$(filter-out $(REGRESS_TESTS),$(TOP_MIX_TESTS)),$(call top_mix_seed,$(test))))
top_mix_vectors = python3 dv/py/top_vectors.py --out $(TOP_VECTORS) --mix $(1) > $(TOP_VECTORS)/mix_seed$(1).log

$(TOP_VECTORS)/done: dv/py/top_vectors.py dv/py/mz_vectors.py dv/py/top_ed_vectors.py dv/tests/cases/top_cases.txt \
  | $(BUILD)/vectors
	python3 dv/py/top_vectors.py --out $(TOP_VECTORS) --seed $(SEED) > $(TOP_VECTORS).log
	$(foreach seed,$(top_ci_mix_seeds),$(call top_mix_vectors,$(seed)) && )$(top_ed_vectors)
	touch $@
	touch $(TOP_ED_VECTORS) $(foreach seed,$(top_ci_mix_seeds),$(TOP_VECTORS)/mix_seed$(seed).done)

# Models and checker against the loop-back stand-in
TESTS += top/top_loopback
top_loopback_BENCH := mz_top_loopback
top_loopback_PRE := $(TOP_VECTORS)/done
top_loopback_ARGS = $(TOP_ARGS) +TEST=loopback

# Every vector through the model, against the transport block it was built from
TESTS += top/top_model_vectors
top_model_vectors_BENCH := mz_top_loopback
top_model_vectors_PRE := $(TOP_VECTORS)/done
top_model_vectors_ARGS = $(TOP_ARGS) +TEST=model_vectors

# Tests of the block: NAME or NAME:SUFFIX:PARAMETERS, with commas between parameters
TOP_TESTS := registers single_cb single_cb:e1:-GNUM_ENGINES=1 single_cb:e4:-GNUM_ENGINES=4 \
  multi_cb multi_cb:e1:-GNUM_ENGINES=1 multi_cb:l96:-GLANES=96 multi_cb:l192:-GLANES=192 \
  multi_cb:w6:-GLLR_W=6,-GHARQ_W=6 rv_all:w7:-GLLR_W=7,-GHARQ_W=7 mixed_queues:j2:-GJOBS_PER_QUEUE=2 \
  random_mix random_mix:r16:+ROUNDS=16 random_mix:s2:+ROUNDS=24 unaligned_cb qm_all rv_all lbrm_rv3 zc2_filler repetition harq_new_data crc_types mixed_queues cq_full \
  reset_mid bad_desc_drain unknown_tag dup_tag slverr_data slverr_cbs slverr_cpl slverr_harq_wr \
  slverr_harq_rd stop_idle drain_reuse abort_ingress abort_walk abort_decode perf_latency \
  perf_latency_soft perf_latency_soft_dr18 perf_throughput perf_throughput_soft q0_preempt stop_pending desc_checks desc_tiny_tbs desc_ed_limit read_stall \
  read_stall:r2:+ROUNDS=2

# Tests of the block that fail today (see the known-issues list); they still run
TOP_KNOWN_FAILS :=

# Random mixes, and the further seeds and rounds that run in make regress alone
TOP_MIX_TESTS := top_random_mix top_random_mix_r16 top_random_mix_s2
REGRESS_TESTS += top_random_mix_r16 top_random_mix_s2

# read_stall with a second round of newly drawn blocks
REGRESS_TESTS += top_read_stall_r2

# Further tests of the block by area, each adding to TOP_TESTS, TOP_KNOWN_FAILS and TOP_MODEL
include $(sort $(wildcard dv/top/tests_*.mk))

comma := ,
top_test_word = $(subst :, ,$(1))
top_test_name = top_$(firstword $(call top_test_word,$(1)))$(if $(word 2,$(call top_test_word,$(1))),_$(word 2,$(call top_test_word,$(1))))

define TOP_TEST_RULES
$(call top_test_name,$(1))_BENCH := mz_ldpc_top
$(call top_test_name,$(1))_PRE := $(TOP_VECTORS)/done
$(call top_test_name,$(1))_ARGS = $(TOP_ARGS) +TEST=$(firstword $(call top_test_word,$(1))) $(subst $(comma), ,$(word 3,$(call top_test_word,$(1))))
endef

# The tests join once the top's file list exists
ifneq ($(wildcard rtl/mz_ldpc_top.f),)
$(foreach test,$(TOP_TESTS),$(eval $(call TOP_TEST_RULES,$(test))))
TESTS += $(addprefix top/,$(foreach test,$(TOP_TESTS),$(call top_test_name,$(test))))
KNOWN_FAILS += $(TOP_KNOWN_FAILS)
top_random_mix_SEED := 3
top_random_mix_r16_SEED := 3
top_random_mix_s2_SEED := 7

# Each random mix adds jobs drawn from its own seed to its named cases
top_mix_seed = $(or $($(1)_SEED),$(SEED))
$(foreach test,$(TOP_MIX_TESTS),$(eval $(test)_PRE += $(TOP_VECTORS)/mix_seed$(call top_mix_seed,$(test)).done))
$(foreach test,$(TOP_MIX_TESTS),$(eval $(test)_ARGS += +MIX=mix_seed$(call top_mix_seed,$(test))))
endif

$(TOP_VECTORS)/mix_seed%.done: $(TOP_VECTORS)/done
	$(call top_mix_vectors,$*)
	touch $@
