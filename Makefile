BUILD := build
SEED := 1
JOBS := $(shell nproc)
# The wall-clock limit of a simulation only catches a simulator that hangs. A test's own cycle
# watchdog ends a hung design, and the longest tests take over 900 s on a loaded machine.
SIM_TIMEOUT := 2400
# With FIRST_ERROR=1 a simulation ends at its first error. The mutant runs need only the first one, and
# make test counts them all.
FIRST_ERROR := 0

# A test G/T runs bench tb_T from dv/G/tb_T.f. Optional per-test variables: T_PRE (a target made
# first), T_ARGS (simulator arguments), T_SEED, and T_BENCH (run tb_B of dv/G/tb_B.f instead).
TESTS :=

# A check C runs the shell command $(C_CMD), with optional C_PRE. It passes when the command exits 0 and
# its log has a line starting with PASS.
CHECKS :=

# Tests that fail today and stand in the known-issues list of the README. They run, and their failure is
# reported as KNOWN without failing make test.
KNOWN_FAILS :=

# Further seeds of the random mixes, beyond the first of each build. They run in make regress, not in
# make test.
REGRESS_TESTS :=

# Shipped builds as FILE_LIST:TOP. Each is linted and elaborated with that top.
LINT_BUILDS := rtl/common.f:mz_ram_sp rtl/common.f:mz_ram_1r1w rtl/common.f:mz_fifo rtl/common.f:mz_crc \
  rtl/common.f:mz_cbg_divide \
  rtl/mz_dec_engine.f:mz_dec_engine rtl/mz_ldpc_top.f:mz_ldpc_top rtl/mz_ldpc_top.f:mz_ldpc_top:NUM_ENGINES=1 \
  rtl/mz_ldpc_top.f:mz_ldpc_top:NUM_ENGINES=3

# The longest builds of the goals given: the top's coverage build, which vl_top_single_cb also runs, the
# engine's Verilator build, and the lint and elaboration of the top. make starts jobs goal by goal, in the
# order of each goal's prerequisites, so these lead the list of every goal and start first whichever goal
# comes first. A goal only lists builds that some goal given needs.
top_builds := rtl.mz_ldpc_top.f.mz_ldpc_top rtl.mz_ldpc_top.f.mz_ldpc_top.NUM_ENGINES1
goals_given = $(patsubst all,lint test elab,$(or $(MAKECMDGOALS),all))
FIRST_BUILDS = $(if $(filter test coverage,$(goals_given)),cov-build-top) \
  $(if $(filter test,$(goals_given)),vl-engine) \
  $(if $(filter lint,$(goals_given)),$(foreach build,$(top_builds),lint-verilator.$(build) lint-slang.$(build))) \
  $(if $(filter elab,$(goals_given)),$(addprefix elab.,$(top_builds)))

include tools/tools.mk
-include $(sort $(wildcard dv/*/tests.mk))

VERILATOR_LINT := verilator --lint-only -Wall --quiet --Mdir $(BUILD)/lint/obj rtl/lint_waivers.vlt
SLANG_LINT := slang -Wextra -Werror --quiet
OPEN_COMMANDS := verilator slang python3 timeout gcc eqy sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla tar git shuf

.PHONY: all lint test elab synth check-tools FORCE
.DEFAULT_GOAL := all
all: lint test elab

check-tools:
	@missing=""; \
	for command in $(TOOL_COMMANDS) $(OPEN_COMMANDS); do \
	  command -v $$command > /dev/null || missing="$$missing $$command"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi

$(BUILD)/sim $(BUILD)/check $(BUILD)/lint $(BUILD)/elab $(BUILD)/vectors $(BUILD)/synth:
	@mkdir -p $@

# Run a command with its output in a log, and show the log if it fails
logged = $(1) > $(2) 2>&1 || { cat $(2); echo "FAIL $(3)"; exit 1; }

# SIMULATION
test_names := $(notdir $(TESTS))
test_group = $(patsubst %/,%,$(dir $(filter %/$(1),$(TESTS))))
test_bench = tb_$(or $($(1)_BENCH),$(1))
test_seed = $(or $($(1)_SEED),$(SEED))

# The C sources in a test's arguments are built once into a shared library for each set of sources,
# and the simulator loads the library instead of compiling the sources for every test. A library is
# named after its sources, with @ for each slash and + between sources. A test's arguments are
# expanded once for the prerequisites and once for the command, because one of them runs a program.
space := $(subst ,, )
library_name = $(subst $(space),+,$(strip $(subst /,@,$(filter %.c,$(1)))))
library_sources = $(subst @,/,$(subst +, ,$(1)))
test_library = $(patsubst %,$(BUILD)/sim/dpi/%.so,$(call library_name,$($(1)_ARGS)))
sim_args = $(filter-out %.c,$(1)) $(patsubst %,$(SIM_DPI_LIBRARY) $(BUILD)/sim/dpi/%,$(call library_name,$(1)))

# Tests of one bench with the same parameters and defines share a compiled bench in the simulator's
# cache, which checks the sources of every entry before it uses one.
SIM_CACHE_DIR := $(BUILD)/sim/cache

.SECONDEXPANSION:

# Every header beside the sources is a prerequisite. The library is written under a name of its own
# and then moved, so that a test never loads a part-written file.
$(BUILD)/sim/dpi/%.so: $$(call library_sources,$$*) $$(wildcard $$(addsuffix *.h,$$(sort $$(dir $$(call library_sources,$$*)))))
	@mkdir -p $(@D)
	@$(call logged,gcc -O2 -std=c99 -Wall -Wextra -Werror -shared -fPIC -o $@.$$$$ $(filter %.c,$^) -lm,$@.log,DPI library $*); \
	mv $@.$$$$ $@

# The run always records its exit code, so that make test can report every test. Its wall time goes to
# NAME.time and the processor time of its commands, user and system, to NAME.cpu. The shell's times
# builtin is written to a file first, because in a pipe it would run in a subshell without children.
processor_seconds = awk 'NR == 2 { total = 0; for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } printf "%.0f\n", total }'

# The run always records its exit code, so that make test can report every test.
$(BUILD)/sim/%.rc: FORCE $$($$*_PRE) $$(call test_library,$$*) | $(BUILD)/sim
	@echo "sim   $*"
	@status=0; start=$$(date +%s); \
	timeout $(SIM_TIMEOUT) $(SIM) $(SIM_FLAGS) $(if $(filter 1,$(FIRST_ERROR)),$(SIM_FIRST_ERROR)) $(SIM_CACHE) $(SIM_CACHE_DIR) \
	  $(SIM_FILES) dv/$(call test_group,$*)/$(call test_bench,$*).f \
	  $(SIM_TOP) $(call test_bench,$*) $(SIM_SEED) $(call test_seed,$*) $(call sim_args,$($*_ARGS)) \
	  > $(BUILD)/sim/$*.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/sim/$*.time; \
	times > $(BUILD)/sim/$*.times; $(processor_seconds) $(BUILD)/sim/$*.times > $(BUILD)/sim/$*.cpu; \
	echo $$status > $@

$(BUILD)/check/%.rc: FORCE $$($$*_PRE) | $(BUILD)/check
	@echo "check $*"
	@status=0; start=$$(date +%s); \
	( $($*_CMD) ) > $(BUILD)/check/$*.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/check/$*.time; \
	times > $(BUILD)/check/$*.times; $(processor_seconds) $(BUILD)/check/$*.times > $(BUILD)/check/$*.cpu; \
	echo $$status > $@

# A test passes when its command exits 0 and the log has a line starting with PASS.
test_dir = $(if $(filter $(1),$(CHECKS)),check,sim)
test_verdict = test "$$(cat $(BUILD)/$(call test_dir,$(1))/$(1).rc)" = 0 && grep -q '^PASS' $(BUILD)/$(call test_dir,$(1))/$(1).log

sim-%: $(BUILD)/sim/%.rc
	@if $(call test_verdict,$*); then grep '^PASS' $(BUILD)/sim/$*.log; \
	else tail -n 30 $(BUILD)/sim/$*.log; echo "FAIL $* (log $(BUILD)/sim/$*.log)"; exit 1; fi

check-%: $(BUILD)/check/%.rc
	@if $(call test_verdict,$*); then grep '^PASS' $(BUILD)/check/$*.log; \
	else tail -n 30 $(BUILD)/check/$*.log; echo "FAIL $* (log $(BUILD)/check/$*.log)"; exit 1; fi

# The longest runs start first, so that the last jobs to finish are short ones. The list is in order of
# the processor times of the two-core CI run.
SLOW_FIRST := vl_top_single_cb vl_eng_corner top_outstanding_limits top_read_stall top_desc_checks formal_faults \
  top_perf_throughput_soft top_perf_throughput top_perf_latency_soft_dr18 top_ed_random_mix \
  top_perf_throughput_worst_soft top_perf_throughput_worst formal_dma_wr_responses \
  top_random_mix eng_sizes eng_ed_sizes top_q0_preempt top_cbg_groupings top_ed_random_mix_e4 top_harq_slow_writes \
  top_soft_cases top_lbrm_rv3 top_soft_abort top_multi_cb_w6 top_multi_cb_e1 top_ed_random_mix_e3 \
  top_ed_random_mix_w7 top_multi_cb top_harq_hazard_hold top_ed_random_mix_w6 top_soft_decode formal_dma_wr_reach \
  top_abort_ingress eng_ed_directed top_ed_queues

# make -j starts a target whose prerequisite is still being made only on its next pass over the goals,
# after every other test has started. Inputs that a test makes through a chain of targets are therefore
# listed ahead of the tests, so that they are made before make reaches the test.
TEST_INPUTS = $(FER_BUILD)/ed_sample_ci/run.txt
test_rc = $(if $(filter $(1),$(CHECKS)),$(BUILD)/check/$(1).rc,$(BUILD)/sim/$(1).rc)
slow_first = $(foreach name,$(SLOW_FIRST),$(filter $(name),$(1))) $(filter-out $(SLOW_FIRST),$(1))
ci_names = $(filter-out $(REGRESS_TESTS),$(CHECKS) $(test_names))

# One line a test with its verdict, then the counts; fails on a failure not in KNOWN_FAILS
define test_summary
@passed=0; known=0; failed=0; \
for name in $(1); do \
  dir=$$(case " $(CHECKS) " in *" $$name "*) echo check;; *) echo sim;; esac); \
  if test "$$(cat $(BUILD)/$$dir/$$name.rc)" = 0 && grep -q '^PASS' $(BUILD)/$$dir/$$name.log; \
  then verdict=PASS; passed=$$((passed + 1)); \
  elif case " $(KNOWN_FAILS) " in *" $$name "*) true;; *) false;; esac; \
  then verdict=KNOWN; known=$$((known + 1)); \
  else verdict=FAIL; failed=$$((failed + 1)); fi; \
  echo "$$verdict  $$name  $$(cat $(BUILD)/$$dir/$$name.time 2>/dev/null || echo -)s  $$(cat $(BUILD)/$$dir/$$name.cpu 2>/dev/null || echo -)s cpu  $(BUILD)/$$dir/$$name.log"; \
done; \
echo "$$passed passed, $$known known failures, $$failed failed"; \
test $$failed = 0 -a $$passed -gt 0
endef

.PHONY: regress
test: $(FIRST_BUILDS) check-tools $(TEST_INPUTS) $(foreach name,$(call slow_first,$(ci_names)),$(call test_rc,$(name)))
	$(call test_summary,$(ci_names))

regress: check-tools $(foreach name,$(call slow_first,$(REGRESS_TESTS)),$(call test_rc,$(name)))
	$(call test_summary,$(REGRESS_TESTS))

# LINT AND ELABORATION
# A build is FILE_LIST:TOP, or FILE_LIST:TOP:NAME=VALUE,... with parameters of the top.
comma := ,
build_name = $(subst =,,$(subst $(comma),.,$(subst /,.,$(subst :,.,$(1)))))
build_word = $(word $(2),$(subst :, ,$(1)))
build_list = $(call build_word,$(1),1)
build_top = $(call build_word,$(1),2)
build_params = $(subst $(comma), ,$(call build_word,$(1),3))

# Some engine signals are read only by the engine's checkers, so the lint of a build with engines reads
# those checkers too. Synthesis and the elaboration check read the product alone.
build_checkers = $(if $(filter rtl/mz_dec_engine.f rtl/mz_ldpc_top.f,$(call build_list,$(1))),dv/common/mz_check_pkg.sv -f rtl/dec/mz_dec_checkers.f)

define BUILD_RULES
lint-verilator.$(call build_name,$(1)): check-tools | $(BUILD)/lint
	@$(call logged,$(VERILATOR_LINT) -f $(call build_list,$(1)) $(call build_checkers,$(1)) --top-module $(call build_top,$(1)) $(addprefix -G,$(call build_params,$(1))),$(BUILD)/lint/verilator.$(call build_name,$(1)).log,verilator $(1))
	@echo "lint  verilator $(1)"

lint-slang.$(call build_name,$(1)): check-tools | $(BUILD)/lint
	@$(call logged,$(SLANG_LINT) -f $(call build_list,$(1)) $(call build_checkers,$(1)) --top $(call build_top,$(1)) $(addprefix -G,$(call build_params,$(1))),$(BUILD)/lint/slang.$(call build_name,$(1)).log,slang $(1))
	@echo "lint  slang $(1)"

elab.$(call build_name,$(1)): check-tools | $(BUILD)/elab
	@$(call logged,$(ELAB_LINT) $(ELAB_TOP) $(call build_top,$(1)) $(addprefix $(ELAB_PARAM),$(call build_params,$(1))) $(ELAB_FILES) $(call build_list,$(1)),$(BUILD)/elab/$(call build_name,$(1)).log,elab $(1))
	@echo "elab  $(1)"
endef

$(foreach build,$(LINT_BUILDS),$(eval $(call BUILD_RULES,$(build))))

lint: $(FIRST_BUILDS) $(foreach build,$(LINT_BUILDS),lint-verilator.$(call build_name,$(build)) lint-slang.$(call build_name,$(build)))

elab: $(FIRST_BUILDS) $(foreach build,$(LINT_BUILDS),elab.$(call build_name,$(build)))

# SYNTHESIS
# make synth builds the engine at ENGINE_LANES and the default top at the slow corner with the RAM
# macros, and fails while either misses the clock. The figures stand in $(BUILD)/synth/*/summary.txt.
ENGINE_LANES := 384
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
synth_run = $(SYNTH) $(SYNTH_FLAGS) $(SYNTH_MARGIN) $(SYNTH_PLATFORM)$(PLATFORM_DIR) $(SYNTH_SDC)syn/mz.sdc \
  $(SYNTH_TOP)$(1) $(SYNTH_FILES)$(2) $(SYNTH_OUT)$(BUILD)/synth/$(3) $(addprefix $(SYNTH_PARAM),$(4))

$(BUILD)/synth/engine_%/summary.txt: FORCE check-tools rtl/mz_dec_engine.f | $(BUILD)/synth
	@echo "synth mz_dec_engine LANES=$*"
	@rm -f $@
	@$(call logged,$(call synth_run,mz_dec_engine,rtl/mz_dec_engine.f,engine_$*,LANES=$*),$(BUILD)/synth/engine_$*.log,synth engine_$*)

$(BUILD)/synth/top/summary.txt: FORCE check-tools rtl/mz_ldpc_top.f | $(BUILD)/synth
	@echo "synth mz_ldpc_top"
	@rm -f $@
	@$(call logged,$(call synth_run,mz_ldpc_top,rtl/mz_ldpc_top.f,top),$(BUILD)/synth/top.log,synth top)

synth: $(BUILD)/synth/engine_$(ENGINE_LANES)/summary.txt $(BUILD)/synth/top/summary.txt
	@missed=0; \
	for summary in $^; do \
	  awk '{ value[$$1] = $$2 } END { \
	    if (!("netlist_wns_ps" in value) || !("estimate_wns_ps" in value)) { print "no slack in " FILENAME; exit 1 } \
	    printf "%-28s cells %8d  macros %5d  area %9.0f um2  slack %7.1f ps  estimate %7.1f ps\n", FILENAME, \
	      value["cells"], value["macros"], value["cell_area_um2"] + value["macro_area_um2"], \
	      value["netlist_wns_ps"], value["estimate_wns_ps"]; \
	    exit (value["netlist_wns_ps"] < 0 || value["estimate_wns_ps"] < 0) }' $$summary || missed=1; \
	done; \
	if [ $$missed = 1 ]; then echo "FAIL synth: the clock of 2,604 ps is missed"; exit 1; fi

FORCE:

# PERFORMANCE AND MUTANTS
.PHONY: latency throughput mutants compile-check mut-engine mut-top mut-sor
LATENCY_TESTS := top_perf_latency top_perf_latency_ed top_perf_latency_soft top_perf_latency_ed_soft \
  top_perf_latency_soft_dr18
THROUGHPUT_TESTS := top_perf_throughput top_perf_throughput_soft top_perf_throughput_worst \
  top_perf_throughput_worst_soft
latency: $(addprefix sim-,$(LATENCY_TESTS))
	@grep -h '^PERF' $(addprefix $(BUILD)/sim/,$(addsuffix .log,$(LATENCY_TESTS)))

# The figures are printed whatever the verdicts, and a test of KNOWN_FAILS does not fail the target
throughput: $(addprefix $(BUILD)/sim/,$(addsuffix .rc,$(THROUGHPUT_TESTS)))
	@grep -h '^PERF' $(addprefix $(BUILD)/sim/,$(addsuffix .log,$(THROUGHPUT_TESTS)))
	$(call test_summary,$(THROUGHPUT_TESTS))

# Each row of dv/mutants.tsv whose unit is in MUTANT_UNITS is planted in a copy and must fail its test.
# A copy that does not compile is a build error, never a kill.
# Rows in MUTANT_KNOWN survive today and stand in the known-issues list of the README.
MUTANT_UNITS := dct ddp fifo crc cbg jfe dsp tbm dma rrc hcb opk enc rmt sor
MUTANT_KNOWN := M49
mutants: check-tools
	python3 scripts/mutants.py run --jobs $(JOBS) --units $(MUTANT_UNITS) --known $(MUTANT_KNOWN)

compile-check:
	$(SIM) $(SIM_COMPILE_ONLY) $(SIM_FILES) rtl/mz_ldpc_top.f $(SIM_TOP) mz_ldpc_top

# Short test sets that the mutants of the engine and of the uplink units must fail
mut-engine: sim-eng_noisy sim-eng_corner
mut-top: sim-top_multi_cb sim-top_rv_all sim-top_bad_desc_drain sim-top_slverr_cpl sim-top_desc_checks sim-top_reset_mid
mut-sor: sim-sor_directed sim-sor_random sim-sor_reset_mid
