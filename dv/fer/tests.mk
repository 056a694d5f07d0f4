# FER measurements with the fixed-point model (make accuracy, make ed) and the early-decision sample through
# the engine. The measurements take tens of minutes and stay outside CI.
FER_BUILD := $(BUILD)/fer
FER_LIB := $(FER_BUILD)/libmz_model.so
FER_TABLES := $(FER_BUILD)/mz_bg_tables.txt
FER_ENV := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1

$(FER_TABLES): dv/py/mz_vectors.py
	@mkdir -p $(FER_BUILD)
	python3 dv/py/mz_vectors.py tables --out $@

$(FER_LIB): dv/model/mz_model.c dv/model/mz_dpi.c dv/model/mz_model.h
	@mkdir -p $(FER_BUILD)
	gcc -O2 -std=c99 -Wall -Wextra -Werror -shared -fPIC -o $@ dv/model/mz_model.c dv/model/mz_dpi.c

.PHONY: accuracy ed ed-sample
accuracy: $(FER_LIB) $(FER_TABLES)
	set -o pipefail; $(FER_ENV) python3 dv/fer/accuracy.py --lib $(FER_LIB) --tables $(FER_TABLES) --seed $(SEED) \
	  | tee $(FER_BUILD)/accuracy.log

ED_WORKERS := 3
ed: $(FER_LIB) $(FER_TABLES)
	set -o pipefail; $(FER_ENV) python3 dv/fer/ed_experiment.py --lib $(FER_LIB) --tables $(FER_TABLES) \
	  --workers $(ED_WORKERS) | tee $(FER_BUILD)/ed.log

# EARLY-DECISION SAMPLE THROUGH THE ENGINE
# Operating point and thresholds as chosen by make ed. The sample seeds differ from those of make ed.
ED_SAMPLE_SNR := 1.95
ED_SAMPLE_LIMIT := 7
ED_SAMPLE_T0 := 192
ED_SAMPLE_TD := 0
ED_SAMPLE_SEED := 51
ed_sample_vectors = $(FER_ENV) python3 dv/py/ed_sample_vectors.py --out $(1) --blocks $(2) --seed $(ED_SAMPLE_SEED) \
  --snr $(ED_SAMPLE_SNR) --ed-limit $(ED_SAMPLE_LIMIT) --t0 $(ED_SAMPLE_T0) --td $(ED_SAMPLE_TD) \
  --lib $(FER_LIB) --tables $(FER_TABLES) --min-fallbacks $(3)

# Both samples must hold blocks that fall back
$(FER_BUILD)/ed_sample/run.txt: dv/py/ed_sample_vectors.py dv/fer/mz_link.py $(FER_LIB) $(FER_TABLES)
	$(call ed_sample_vectors,$(dir $@),50,1)

$(FER_BUILD)/ed_sample_ci/run.txt: dv/py/ed_sample_vectors.py dv/fer/mz_link.py $(FER_LIB) $(FER_TABLES)
	$(call ed_sample_vectors,$(dir $@),8,1)

# The 8-block sample runs in make test
TESTS += fer/ed_sample_ci
ed_sample_ci_BENCH := mz_dec_engine
ed_sample_ci_PRE := $(FER_BUILD)/ed_sample_ci/run.txt $(ENGINE_TABLES)
ed_sample_ci_ARGS := $(ENGINE_MODEL) +run=$(FER_BUILD)/ed_sample_ci -G LANES=384 -G HARQ_W=8
$(BUILD)/sim/ed_sample_ci.rc: export MZ_BG_TABLES = $(ENGINE_TABLES)

ed-sample: $(FER_BUILD)/ed_sample/run.txt $(ENGINE_TABLES) | $(BUILD)/sim
	@echo "sim   ed_sample (50 blocks)"
	@status=0; MZ_BG_TABLES=$(ENGINE_TABLES) timeout $(SIM_TIMEOUT) $(SIM) $(SIM_FLAGS) \
	  $(SIM_FILES) dv/fer/tb_mz_dec_engine.f $(SIM_TOP) tb_mz_dec_engine $(SIM_SEED) $(SEED) \
	  $(ENGINE_MODEL) +run=$(FER_BUILD)/ed_sample -G LANES=384 -G HARQ_W=8 > $(BUILD)/sim/ed_sample.log 2>&1 || status=$$?; \
	if [ $$status = 0 ] && grep -q '^PASS' $(BUILD)/sim/ed_sample.log; then grep '^PASS' $(BUILD)/sim/ed_sample.log; \
	else grep -m 5 -i 'error' $(BUILD)/sim/ed_sample.log; tail -n 5 $(BUILD)/sim/ed_sample.log; \
	  echo "FAIL ed_sample (log $(BUILD)/sim/ed_sample.log)"; exit 1; fi
