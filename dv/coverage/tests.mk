# COVERAGE
# Verilator's line and branch counts over the default build, merged from the passing runs into
# $(COV_DIR)/summary.txt, and the top's cover points summed over the COVER lines of the passing top runs
# into $(COV_DIR)/cover_points.txt. make coverage fails on a missing tool, a failed build, a failing run
# that is not in COV_KNOWN_FAILS, under COV_TARGET percent of the RTL's lines or of its branches, and on
# a cover point that no top run hits and that is neither excluded nor in COV_POINTS_KNOWN. Runs are
# targets of their own, so make -j runs them in parallel.
COV_DIR := $(BUILD)/coverage
COV_TARGET := 90
COV_TIMEOUT := 3600
COV_TOOLS := verilator verilator_coverage python3 gcc timeout

# Both warnings are about simulation speed. Loops that Verilator cannot order are in the barrel shifters.
COV_WARN := -Wno-ZERODLY -Wno-UNOPTFLAT

# The compiler's time on the coverage tables, which list every point of every instance, is most of a
# build, so the tables are split into small functions and the code that sets them up is compiled
# without optimization. The code that runs every cycle is optimized, because the top runs took four
# times as long without it, more than the build saves.
COV_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_SIM = verilator --binary --timing --assert --x-initial unique -j $(VL_JOBS) $(VL_WARN) $(COV_OPT) $(COV_WARN) \
  --output-split-cfuncs 2000 --coverage-line --coverage-user

# Runs that fail under Verilator today. They are listed in the summary and their counts are left out.
COV_KNOWN_FAILS :=

# Cover points of the top that no top test reaches today, each in the known-issues list of the README
COV_POINTS_KNOWN :=

# BENCHES
# A bench is built once at its default parameters, as TOP FILE_LIST [OPTIONS]. Every unit of the default
# build is reached through the top. The unit benches that are cheap to build add the cases that the top
# tests cannot force.
COV_BENCHES := top enc rmt dma sor
cov_bench_top := tb_mz_ldpc_top dv/top/tb_mz_ldpc_top.f
cov_bench_enc := tb_mz_enc dv/enc/tb_mz_enc.f
cov_bench_rmt := tb_mz_rmt dv/rmt/tb_mz_rmt.f
cov_bench_dma := tb_mz_dma dv/dma/tb_mz_dma.f
cov_bench_sor := tb_mz_sor dv/sor/tb_mz_sor.f

cov_top = $(word 1,$(cov_bench_$(1)))
cov_list = $(word 2,$(cov_bench_$(1)))
cov_options = $(wordlist 3,9,$(cov_bench_$(1)))

.PHONY: cov-tools
cov-tools:
	@missing=""; \
	for command in $(COV_TOOLS); do command -v $$command > /dev/null || missing="$$missing $$command"; done; \
	if [ -n "$$missing" ]; then echo "FAIL coverage: missing tools:$$missing"; exit 1; fi

# The Verilator include comes later, so its names are expanded in the second pass.
.SECONDEXPANSION:
.PHONY: $(addprefix cov-build-,$(COV_BENCHES))
$(addprefix cov-build-,$(COV_BENCHES)): cov-build-%: cov-tools $$(VL_MODEL)
	@mkdir -p $(COV_DIR)
	@echo "cover build $*"
	@$(COV_SIM) --Mdir $(COV_DIR)/$* --top-module $(call cov_top,$*) $(call cov_options,$*) -f $(call cov_list,$*) \
	  $(VL_MODEL) > $(COV_DIR)/$*.build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/$*.build.log; echo "FAIL coverage build of $*"; exit 1; }

# RUNS
# A run is BENCH.TEST. It takes the plusargs, seed and prerequisites of TEST as the simulator runs it.
# The top tests are those that reach the cover points of the top, each at its shortest, so that every
# point any test reaches is hit here too. They also bring lines and branches above the target. The other
# top tests, the engine bench, whose coverage build alone takes four processor minutes, and every test
# that sets parameters or defines are listed as not run.
COV_TOP_TESTS := top_registers top_single_cb top_unaligned_cb top_qm_all top_rv_all top_zc2_filler top_lbrm_rv3 \
  top_harq_new_data top_cq_full top_mixed_queues top_abort_decode top_bad_desc_drain top_fetch_err \
  top_slverr_data top_slverr_cbs top_slverr_cpl top_slverr_harq_wr top_slverr_harq_rd top_harq_hazard_hold \
  top_harq_slow_writes top_ed_queues top_ed_crc_fallback top_enc_graphs top_enc_qm_rv top_enc_preempt \
  top_enc_abort top_enc_slverr_in top_enc_slverr_out top_ring_base top_soft_cases top_soft_keep \
  top_soft_traffic top_soft_offset_63 top_cbg_retx top_cbg_groupings top_cbg_ctx_errors top_cbg_dr22 top_cbg_abort \
  top_cbg_soft_keep top_cbg_desc_checks top_enc_cbg top_enc_cbg_preempt_abort top_cbg_ctx_rules

COV_ENC_TESTS = $(foreach test,$(ENC_TESTS),$(if $(filter 384,$(call enc_field,$(test),2)),$(call enc_field,$(test),1)))

COV_RUNS = $(addprefix top.,$(filter $(COV_TOP_TESTS),$(SLOW_FIRST)) $(filter-out $(SLOW_FIRST),$(COV_TOP_TESTS))) \
  $(addprefix enc.,$(COV_ENC_TESTS)) $(addprefix rmt.,$(RMT_SUITES)) dma.dma_outstanding $(addprefix sor.,$(COV_SOR_TESTS))

# The SOR bench's tests of make test, for SOR's checker cover points beside the top's
COV_SOR_TESTS := sor_directed sor_random sor_rate sor_reset_mid

# SOR'S CHECKER COVER POINTS
# Every cover statement of SOR's checker must be hit by a passing top run. A point that only the SOR
# bench reaches stands in SOR_BENCH_ONLY with its reason and must be hit there.
SOR_BENCH_ONLY := dv/coverage/sor_bench_only.txt

# Points the sum fails without, so that a renamed or removed point is noticed
SOR_COVER_REQUIRED := c_qm_1 c_qm_2 c_qm_4 c_qm_6 c_qm_8 c_repetition_lap c_wrap_ncb c_unaligned_start \
  c_unaligned_end c_readout_stall c_both_buffers_busy c_urgent c_flush_beat c_gather_flush c_offset_63 \
  c_zero_ahead
SOR_COVER_RUNS = $(addprefix top.,$(COV_TOP_TESTS)) $(addprefix sor.,$(COV_SOR_TESTS))
sor_cover_points = python3 scripts/cover_points.py --checker u_sor_checker --bench-only $(SOR_BENCH_ONLY) \
  --require $(SOR_COVER_REQUIRED) \
  --top-runs $(addprefix $(COV_DIR)/runs/top.,$(COV_TOP_TESTS)) --bench-runs $(addprefix $(COV_DIR)/runs/sor.,$(COV_SOR_TESTS))

cov_all_tests = $(foreach test,$(TOP_TESTS),$(call top_test_name,$(test))) \
  $(foreach suite,$(ENGINE_SUITES),$(call engine_field,$(suite),1)) $(foreach test,$(ENC_TESTS),$(call enc_field,$(test),1)) \
  $(notdir $(filter common/% macros/% sor/%,$(TESTS)))
COV_NOT_RUN = $(filter-out $(foreach run,$(COV_RUNS),$(call cov_run_test,$(run))),$(cov_all_tests))

cov_run_bench = $(firstword $(subst ., ,$(1)))
cov_run_test = $(lastword $(subst ., ,$(1)))

# A test with a random start state in the simulator gets one from Verilator too.
cov_random_state = $(filter $(firstword $(call SIM_RANDOM_STATE,$(SEED),none)),$($(1)_ARGS))
cov_plusargs = $(filter +%,$(filter-out +define+%,$($(1)_ARGS))) +verilator+error+limit+100000 \
  +verilator+seed+$(call test_seed,$(1)) $(if $(call cov_random_state,$(1)),+verilator+rand+reset+2)

$(COV_DIR)/runs:
	@mkdir -p $@

$(COV_DIR)/runs/%.rc: FORCE cov-build-$$(call cov_run_bench,$$*) $$($$(call cov_run_test,$$*)_PRE) \
  $$(if $$(filter top,$$(call cov_run_bench,$$*)),$$(TOP_ED_VECTORS)) | $(COV_DIR)/runs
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
cov_report = status=0; printf '%s\n' $(COV_RUNS) > $(COV_DIR)/runs.txt && \
  printf '%s\n' $(COV_NOT_RUN) > $(COV_DIR)/not_run.txt && \
  python3 scripts/coverage_report.py --runs $(COV_DIR)/runs.txt --not-run $(COV_DIR)/not_run.txt \
  --known $(COV_KNOWN_FAILS) --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) --out $(COV_DIR) \
  || status=1; \
  python3 scripts/cover_points.py --logs $(COV_DIR)/runs --prefix top. --exclusions dv/coverage/cover_exclusions.txt \
  --known $(COV_POINTS_KNOWN) -- $(COV_TOP_TESTS) > $(COV_DIR)/cover_points.txt 2>&1 || status=1; \
  tail -n 1 $(COV_DIR)/cover_points.txt; \
  $(sor_cover_points) > $(COV_DIR)/sor_cover_points.txt 2>&1 || status=1; \
  tail -n 1 $(COV_DIR)/sor_cover_points.txt; exit $$status

coverage: $$(FIRST_BUILDS) cov-tools $$(addprefix $(COV_DIR)/runs/,$$(addsuffix .rc,$$(COV_RUNS)))
	@$(cov_report)

# The report alone, from the runs already made
coverage-report: cov-tools
	@$(cov_report)
