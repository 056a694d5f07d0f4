# Engine suites as name:LANES:HARQ_W, with :random for a random start state of the engine
ENGINE_SUITES := eng_sizes:384:8 eng_lanes96:96:8 eng_lanes192:192:8 eng_noisy:384:8 eng_harq6:384:6 eng_harq7:384:7 \
  eng_corner:384:8:random eng_ed_dev:384:8

# Early-decision suites
ENGINE_SUITES += eng_ed_384:384:8 eng_ed_sizes:384:8 eng_ed_lanes96:96:8 eng_ed_lanes192:192:8 eng_ed_harq6:384:6 \
  eng_ed_harq7:384:7 eng_ed_directed:384:8

# Soft readout suites, with the soft-output width of the engine in SUITE_LLR_W
ENGINE_SUITES += eng_soft:384:8 eng_soft_lanes192:192:8 eng_soft_lanes96:96:8 eng_soft_llr6:384:8
eng_soft_llr6_LLR_W := 6

# A suite takes its cases from SUITE_CASES, or from the common case list
ENGINE_CASES := dv/tests/cases/engine_cases.txt
ENGINE_ED_CASES := dv/tests/cases/engine_ed_cases.txt
eng_ed_384_CASES := $(ENGINE_ED_CASES)
eng_ed_sizes_CASES := $(ENGINE_ED_CASES)
eng_ed_lanes96_CASES := $(ENGINE_ED_CASES)
eng_ed_lanes192_CASES := $(ENGINE_ED_CASES)
eng_ed_harq6_CASES := $(ENGINE_ED_CASES)
eng_ed_harq7_CASES := $(ENGINE_ED_CASES)
eng_ed_directed_CASES := $(ENGINE_ED_CASES)
ENGINE_SOFT_CASES := dv/tests/cases/engine_soft_cases.txt
eng_soft_CASES := $(ENGINE_SOFT_CASES)
eng_soft_lanes192_CASES := $(ENGINE_SOFT_CASES)
eng_soft_lanes96_CASES := $(ENGINE_SOFT_CASES)
eng_soft_llr6_CASES := $(ENGINE_SOFT_CASES)

ENGINE_BUILD := $(BUILD)/engine_tb
ENGINE_VECTORS := $(ENGINE_BUILD)/seed$(SEED)
ENGINE_TABLES := $(ENGINE_BUILD)/mz_bg_tables.txt
ENGINE_MODEL := dv/model/mz_model.c dv/model/mz_dpi.c --c-include dv/model

engine_field = $(word $(2),$(subst :, ,$(1)))
engine_cases = $(or $($(1)_CASES),$(ENGINE_CASES))

# The vectors of a suite are drawn from its case list with the seed of the run.
define ENGINE_TEST
TESTS += engine/$(call engine_field,$(1),1)
$(call engine_field,$(1),1)_BENCH := mz_dec_engine
$(call engine_field,$(1),1)_PRE := $(ENGINE_VECTORS)/$(call engine_field,$(1),1)/run.txt $(ENGINE_TABLES)
$(call engine_field,$(1),1)_ARGS := $(ENGINE_MODEL) +run=$(ENGINE_VECTORS)/$(call engine_field,$(1),1) \
  -G LANES=$(call engine_field,$(1),2) -G HARQ_W=$(call engine_field,$(1),3) \
  $(if $($(call engine_field,$(1),1)_LLR_W),-G LLR_W=$($(call engine_field,$(1),1)_LLR_W)) \
  $(if $(call engine_field,$(1),4),$(call SIM_RANDOM_STATE,$(SEED),mz_dec_engine))
$(BUILD)/sim/$(call engine_field,$(1),1).rc: export MZ_BG_TABLES = $(ENGINE_TABLES)

$(ENGINE_VECTORS)/$(call engine_field,$(1),1)/run.txt: dv/py/engine_vectors.py $(call engine_cases,$(call engine_field,$(1),1))
	python3 dv/py/engine_vectors.py --cases $(call engine_cases,$(call engine_field,$(1),1)) \
	  --suite $(call engine_field,$(1),1) --seed $(SEED) --out $(ENGINE_VECTORS)
endef

$(foreach suite,$(ENGINE_SUITES),$(eval $(call ENGINE_TEST,$(suite))))

$(ENGINE_TABLES): dv/py/mz_vectors.py
	python3 dv/py/mz_vectors.py tables --out $@
