# Engine suites as name:LANES:HARQ_W, with :random for a random start state of the engine
ENGINE_SUITES := eng_sizes:384:8 eng_lanes96:96:8 eng_lanes192:192:8 eng_noisy:384:8 eng_harq6:384:6 eng_harq7:384:7 \
  eng_corner:384:8:random eng_ed_dev:384:8

ENGINE_BUILD := $(BUILD)/engine_tb
ENGINE_VECTORS := $(ENGINE_BUILD)/seed$(SEED)
ENGINE_TABLES := $(ENGINE_BUILD)/mz_bg_tables.txt
ENGINE_MODEL := dv/model/mz_model.c dv/model/mz_dpi.c --c-include dv/model

engine_field = $(word $(2),$(subst :, ,$(1)))

define ENGINE_TEST
TESTS += engine/$(call engine_field,$(1),1)
$(call engine_field,$(1),1)_BENCH := mz_dec_engine
$(call engine_field,$(1),1)_PRE := $(ENGINE_VECTORS)/$(call engine_field,$(1),1)/run.txt $(ENGINE_TABLES)
$(call engine_field,$(1),1)_ARGS := $(ENGINE_MODEL) +run=$(ENGINE_VECTORS)/$(call engine_field,$(1),1) \
  -G LANES=$(call engine_field,$(1),2) -G HARQ_W=$(call engine_field,$(1),3) \
  $(if $(call engine_field,$(1),4),$(call SIM_RANDOM_STATE,$(SEED),mz_dec_engine))
$(BUILD)/sim/$(call engine_field,$(1),1).rc: export MZ_BG_TABLES = $(ENGINE_TABLES)
endef

$(foreach suite,$(ENGINE_SUITES),$(eval $(call ENGINE_TEST,$(suite))))

# The vectors of a suite are drawn from the case list with the seed of the run.
$(ENGINE_VECTORS)/%/run.txt: dv/py/engine_vectors.py dv/tests/cases/engine_cases.txt
	python3 dv/py/engine_vectors.py --cases dv/tests/cases/engine_cases.txt --suite $* --seed $(SEED) \
	  --out $(ENGINE_VECTORS)

$(ENGINE_TABLES): dv/py/mz_vectors.py
	python3 dv/py/mz_vectors.py tables --out $@
