# COVERAGE
# Verilator's line, branch and cover-point counts over the benches, merged from the passing runs into
# $(COV_DIR)/summary.txt. make coverage fails under COV_TARGET percent of the RTL's lines or of its
# branches, and on a failing run that is not in COV_KNOWN_FAILS. Runs are targets of their own, so
# make -j runs them in parallel.
COV_DIR := $(BUILD)/coverage
COV_TARGET := 90
COV_TIMEOUT := 3600
# Both warnings are about simulation speed. Loops that Verilator cannot order are in the barrel shifters.
COV_WARN := -Wno-ZERODLY -Wno-UNOPTFLAT
COV_SIM = verilator --binary --timing --assert --x-initial unique -j $(VL_JOBS) $(VL_WARN) $(VL_OPT) $(COV_WARN) \
  --coverage-line --coverage-user

# Runs that fail under Verilator today. They are listed in the summary and their counts are left out.
COV_KNOWN_FAILS :=

# BENCHES
# A bench is built once at its default parameters, as TOP FILE_LIST [OPTIONS]. The macro variants of the
# common benches build with the ASAP7 macro models, because only they reach the macro side of the RAM
# wrappers. The top at 96 lanes is the one other parameter set, because it takes Zc above LANES.
COV_BENCHES := top top_l96 engine enc rmt dma ram ram_macros fifo fifo_macros crc
cov_bench_top := tb_mz_ldpc_top dv/top/tb_mz_ldpc_top.f
cov_bench_top_l96 := tb_mz_ldpc_top dv/top/tb_mz_ldpc_top.f -GLANES=96
cov_bench_engine := tb_mz_dec_engine dv/engine/tb_mz_dec_engine.f
cov_bench_enc := tb_mz_enc dv/enc/tb_mz_enc.f
cov_bench_rmt := tb_mz_rmt dv/rmt/tb_mz_rmt.f
cov_bench_dma := tb_mz_dma dv/dma/tb_mz_dma.f
cov_bench_ram := tb_mz_ram dv/common/tb_mz_ram.f
cov_bench_ram_macros := tb_mz_ram dv/common/tb_mz_ram.f +define+MZ_ASAP7_MACROS
cov_bench_fifo := tb_mz_fifo dv/common/tb_mz_fifo.f
cov_bench_fifo_macros := tb_mz_fifo dv/common/tb_mz_fifo.f +define+MZ_ASAP7_MACROS
cov_bench_crc := tb_mz_crc dv/common/tb_mz_crc.f

cov_top = $(word 1,$(cov_bench_$(1)))
cov_list = $(word 2,$(cov_bench_$(1)))
cov_options = $(wordlist 3,9,$(cov_bench_$(1)))

# The Verilator include comes later, so its names are expanded in the second pass.
.SECONDEXPANSION:
.PHONY: $(addprefix cov-build-,$(COV_BENCHES))
$(addprefix cov-build-,$(COV_BENCHES)): cov-build-%: $$(VL_MODEL)
	@mkdir -p $(COV_DIR)
	@echo "cover build $*"
	@$(COV_SIM) --Mdir $(COV_DIR)/$* --top-module $(call cov_top,$*) $(call cov_options,$*) -f $(call cov_list,$*) \
	  $(VL_MODEL) > $(COV_DIR)/$*.build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/$*.build.log; echo "FAIL coverage build of $*"; exit 1; }

# RUNS
# A run is BENCH.TEST. It takes the plusargs, seed and prerequisites of TEST as the simulator runs it.
# Tests that set parameters or defines need a build of their own and are listed as not run.
comma := ,
cov_default_top = $(if $(filter -G%,$(subst $(comma), ,$(word 3,$(call top_test_word,$(1))))),,$(1))
cov_default_engine = $(if $(and $(filter 384,$(call engine_field,$(1),2)),$(filter 8,$(call engine_field,$(1),3))),$(1))
cov_default_enc = $(if $(filter 384,$(call enc_field,$(1),2)),$(1))

COV_TOP_TESTS = $(foreach test,$(TOP_TESTS),$(if $(call cov_default_top,$(test)),$(call top_test_name,$(test))))
COV_ENGINE_TESTS = $(foreach suite,$(ENGINE_SUITES),$(if $(call cov_default_engine,$(suite)),$(call engine_field,$(suite),1)))
COV_ENC_TESTS = $(foreach test,$(ENC_TESTS),$(if $(call cov_default_enc,$(test)),$(call enc_field,$(test),1)))

# The longest runs start first, as in make test.
COV_RUNS = $(addprefix top.,$(filter $(COV_TOP_TESTS),$(SLOW_FIRST)) $(filter-out $(SLOW_FIRST),$(COV_TOP_TESTS))) \
  $(addprefix engine.,$(filter $(COV_ENGINE_TESTS),$(SLOW_FIRST)) $(filter-out $(SLOW_FIRST),$(COV_ENGINE_TESTS))) \
  $(addprefix enc.,$(COV_ENC_TESTS)) $(addprefix rmt.,$(RMT_SUITES)) dma.dma_outstanding \
  ram.mz_ram ram_macros.mz_ram_macros fifo.mz_fifo fifo_macros.mz_fifo_macros crc.mz_crc \
  $(COV_TOP_L96_RUNS)
COV_TOP_L96_RUNS := top_l96.top_multi_cb_l96 top_l96.top_enc_small_l96 top_l96.top_ed_random_mix_l96

COV_NOT_RUN = $(filter-out $(foreach run,$(COV_TOP_L96_RUNS),$(call cov_run_test,$(run))), \
  $(foreach test,$(TOP_TESTS),$(if $(call cov_default_top,$(test)),,$(call top_test_name,$(test))))) \
  $(foreach suite,$(ENGINE_SUITES),$(if $(call cov_default_engine,$(suite)),,$(call engine_field,$(suite),1))) \
  $(foreach test,$(ENC_TESTS),$(if $(call cov_default_enc,$(test)),,$(call enc_field,$(test),1))) \
  $(notdir $(filter macros/%,$(TESTS)))

cov_run_bench = $(firstword $(subst ., ,$(1)))
cov_run_test = $(lastword $(subst ., ,$(1)))

# A test with a random start state in the simulator gets one from Verilator too.
cov_random_state = $(filter $(firstword $(call SIM_RANDOM_STATE,$(SEED),none)),$($(1)_ARGS))
cov_plusargs = $(filter +%,$(filter-out +define+%,$($(1)_ARGS))) +verilator+error+limit+100000 \
  +verilator+seed+$(call test_seed,$(1)) $(if $(call cov_random_state,$(1)),+verilator+rand+reset+2)

$(COV_DIR)/runs:
	@mkdir -p $@

$(COV_DIR)/runs/%.rc: FORCE cov-build-$$(call cov_run_bench,$$*) $$($$(call cov_run_test,$$*)_PRE) \
  $$(if $$(filter top.% top_l96.%,$$*),$$(TOP_ED_VECTORS)) | $(COV_DIR)/runs
	@echo "cover $*"
	@rm -f $(COV_DIR)/runs/$*.dat
	@status=0; start=$$(date +%s); \
	MZ_BG_TABLES=$(ENGINE_TABLES) timeout $(COV_TIMEOUT) \
	  $(COV_DIR)/$(call cov_run_bench,$*)/V$(call cov_top,$(call cov_run_bench,$*)) \
	  $(call cov_plusargs,$(call cov_run_test,$*)) +verilator+coverage+file+$(COV_DIR)/runs/$*.dat \
	  > $(COV_DIR)/runs/$*.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(COV_DIR)/runs/$*.time; \
	echo $$status > $@

# REPORT
.PHONY: coverage coverage-report
cov_report = printf '%s\n' $(COV_RUNS) > $(COV_DIR)/runs.txt && \
  printf '%s\n' $(COV_NOT_RUN) > $(COV_DIR)/not_run.txt && \
  python3 scripts/coverage_report.py --runs $(COV_DIR)/runs.txt --not-run $(COV_DIR)/not_run.txt \
  --known $(COV_KNOWN_FAILS) --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) --out $(COV_DIR)

coverage: $$(addprefix $(COV_DIR)/runs/,$$(addsuffix .rc,$$(COV_RUNS)))
	@$(cov_report)

# The report alone, from the runs already made
coverage-report:
	@$(cov_report)
