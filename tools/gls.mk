# GATE-LEVEL SIMULATION
# make gls synthesizes the top and runs each top test of GLS_TESTS against the netlist, with the
# registers of the cells and macros starting unknown. It is not part of make test. GLS_PARAMETERS
# gives top parameters for a smaller build (NUM_ENGINES=1 LANES=96 is the smallest with every
# unit), and each build has a folder of its own. The tests run side by side under make -j.
GLS_PARAMETERS :=
GLS_TESTS := single_cb multi_cb qm_all rv_all lbrm_rv3 zc2_filler harq_new_data crc_types mixed_queues \
  cq_full registers bad_desc_drain slverr_cpl slverr_harq_rd fetch_err abort_decode stop_idle reset_mid \
  ed_queues enc_graphs enc_qm_rv enc_small enc_order enc_abort enc_slverr_in enc_slverr_out enc_stop_idle \
  enc_reset_mid enc_loop ring_base
GLS_SEED := 1
GLS_TIMEOUT := 14400
gls_empty :=
gls_space := $(gls_empty) $(gls_empty)
GLS_DIR = $(BUILD)/gls/$(or $(subst =,,$(subst $(gls_space),.,$(strip $(GLS_PARAMETERS)))),default)
GLS_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_SOURCES = $(wildcard rtl/*.f rtl/include/* rtl/*/*.v rtl/*/*.vh rtl/*/*.sv rtl/*/*.f) syn/mz.sdc tools/synth.tcl

# Folder of the netlist under test. GLS_SYNTH=$(BUILD)/synth/top takes the default top of make synth,
# which the same command builds, instead of synthesizing it again. That netlist is used as it
# stands, so it is refused when a source is newer than its summary.
GLS_SYNTH = $(GLS_DIR)/synth

# Timing checks are off because the netlist carries no delays. No start value is given, so every
# register and macro word starts unknown.
GLS_SIM_FLAGS := $(SIM_FLAGS) -nospecify

.PHONY: gls gls-synth $(GLS_DIR)/vectors
gls-synth: $(GLS_DIR)/synth/summary.txt

$(GLS_DIR)/synth/summary.txt: $(GLS_SOURCES) | check-tools
	@mkdir -p $(GLS_DIR)
	@echo "synth mz_ldpc_top $(GLS_PARAMETERS)"
	@rm -f $@
	@start=$$(date +%s); \
	$(call logged,$(SYNTH) $(SYNTH_FLAGS) $(SYNTH_PLATFORM)$(PLATFORM_DIR) $(SYNTH_SDC)syn/mz.sdc \
	  $(SYNTH_TOP)mz_ldpc_top $(SYNTH_FILES)rtl/mz_ldpc_top.f $(SYNTH_OUT)$(GLS_DIR)/synth \
	  $(addprefix $(SYNTH_PARAM),$(GLS_PARAMETERS)),$(GLS_DIR)/synth.log,synth gls); \
	echo $$(( $$(date +%s) - start )) > $(GLS_DIR)/synth.time

$(GLS_DIR)/synth/netlist.v: $(GLS_DIR)/synth/summary.txt ;

# The bench wraps the netlist in a module of the top's name, so the netlist's top is renamed.
$(GLS_DIR)/netlist.v: $(GLS_SYNTH)/netlist.v FORCE
	@mkdir -p $(@D)
	@test -f $(GLS_SYNTH)/summary.txt || { echo "FAIL gls: no summary in $(GLS_SYNTH)"; exit 1; }
	@newer="$$(find $(GLS_SOURCES) -newer $(GLS_SYNTH)/summary.txt)"; \
	test -z "$$newer" || { echo "FAIL gls: the netlist of $(GLS_SYNTH) is older than $$newer"; exit 1; }
	@grep -q '^module mz_ldpc_top(' $< || { echo "FAIL gls: no top in the netlist"; exit 1; }
	@sed '0,/^module mz_ldpc_top(/s//module mz_ldpc_top_netlist(/' $< > $@.part
	@mv $@.part $@
	@echo "$(GLS_SYNTH)" > $(GLS_DIR)/netlist.from

# A test passes when the simulator exits 0, the bench prints PASS, and the reset-exit checker saw
# no unknown control output after a release. Every run records its verdict, so that make gls reports
# each test. The vectors, the early-decision tests' wrong-CRC words among them, come from the top
# tests' own rules, which are read after this file.
$(GLS_DIR)/vectors: FORCE
	@$(MAKE) --no-print-directory $(TOP_VECTORS)/done $(TOP_ED_VECTORS)

$(GLS_DIR)/%.verdict: $(GLS_DIR)/netlist.v $(GLS_DIR)/vectors FORCE | check-tools
	@echo "gls   $* $(GLS_PARAMETERS)"
	@status=0; start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(SIM) $(GLS_SIM_FLAGS) $(addprefix -v ,$(GLS_CELL_MODELS)) $(GLS_DIR)/netlist.v \
	  $(SIM_FILES) dv/gls/tb_mz_ldpc_top.f $(SIM_TOP) tb_mz_ldpc_top $(SIM_SEED) $(GLS_SEED) \
	  $(TOP_ARGS) +TEST=$* $(addprefix -G,$(GLS_PARAMETERS)) \
	  > $(GLS_DIR)/$*.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(GLS_DIR)/$*.time; \
	if test $$status = 0 && grep -q '^PASS' $(GLS_DIR)/$*.log && \
	  grep -q '^reset exit: .* after release [1-9][0-9]*, unknown in 0$$' $(GLS_DIR)/$*.log; then \
	  echo "PASS $* $$(cat $(GLS_DIR)/$*.time) s" > $@; \
	else echo "FAIL $* $$(cat $(GLS_DIR)/$*.time) s (log $(GLS_DIR)/$*.log)" > $@; fi

gls: $(addprefix $(GLS_DIR)/,$(addsuffix .verdict,$(GLS_TESTS)))
	@echo "gls   netlist of $(GLS_SYNTH), $$(grep '^cells' $(GLS_SYNTH)/summary.txt | awk '{print $$2}') cells and $$(grep '^macros' $(GLS_SYNTH)/summary.txt | awk '{print $$2}') macros"
	@for test in $(GLS_TESTS); do grep '^reset exit' $(GLS_DIR)/$$test.log | sed "s/^/$$test: /"; cat $(GLS_DIR)/$$test.verdict; done
	@! grep -q '^FAIL' $(addprefix $(GLS_DIR)/,$(addsuffix .verdict,$(GLS_TESTS)))
