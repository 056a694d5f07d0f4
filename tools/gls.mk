# GATE-LEVEL SIMULATION
# make gls synthesizes the top and runs the top test GLS_TEST against the netlist, with the registers
# of the cells and macros starting unknown. It is not part of make test. GLS_PARAMETERS gives top
# parameters for a smaller build (NUM_ENGINES=1 LANES=96 is the smallest with every unit), and each
# build has a folder of its own.
GLS_PARAMETERS :=
GLS_TEST := single_cb
GLS_SEED := 1
GLS_TIMEOUT := 7200
gls_empty :=
gls_space := $(gls_empty) $(gls_empty)
GLS_DIR = $(BUILD)/gls/$(or $(subst =,,$(subst $(gls_space),.,$(strip $(GLS_PARAMETERS)))),default)
GLS_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_SOURCES = $(wildcard rtl/*.f rtl/include/* rtl/*/*.v rtl/*/*.vh) syn/mz.sdc tools/synth.tcl

# Timing checks are off because the netlist carries no delays. No start value is given, so every
# register and macro word starts unknown.
GLS_SIM_FLAGS := $(SIM_FLAGS) -nospecify

.PHONY: gls gls-synth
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

# The bench wraps the netlist in a module of the top's name, so the netlist's top is renamed.
$(GLS_DIR)/netlist.v: $(GLS_DIR)/synth/summary.txt
	@grep -q '^module mz_ldpc_top(' $(GLS_DIR)/synth/netlist.v || { echo "FAIL gls: no top in the netlist"; exit 1; }
	@sed '0,/^module mz_ldpc_top(/s//module mz_ldpc_top_netlist(/' $(GLS_DIR)/synth/netlist.v > $@.part
	@mv $@.part $@

# The run passes when the simulator exits 0, the bench prints PASS, and the reset-exit checker saw
# no unknown control output after a release. The vectors come from the top tests' own rule, which
# is read after this file.
gls: $(GLS_DIR)/netlist.v | check-tools
	@$(MAKE) --no-print-directory $(TOP_VECTORS)/done
	@echo "gls   $(GLS_TEST) $(GLS_PARAMETERS)"
	@status=0; start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(SIM) $(GLS_SIM_FLAGS) $(addprefix -v ,$(GLS_CELL_MODELS)) $(GLS_DIR)/netlist.v \
	  $(SIM_FILES) dv/gls/tb_mz_ldpc_top.f $(SIM_TOP) tb_mz_ldpc_top $(SIM_SEED) $(GLS_SEED) \
	  $(TOP_ARGS) +TEST=$(GLS_TEST) $(addprefix -G,$(GLS_PARAMETERS)) \
	  > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(GLS_DIR)/$(GLS_TEST).time; \
	grep '^reset exit' $(GLS_DIR)/$(GLS_TEST).log; \
	if test $$status = 0 && grep -q '^PASS' $(GLS_DIR)/$(GLS_TEST).log && \
	  grep -q '^reset exit: .* after release [1-9][0-9]*, unknown in 0$$' $(GLS_DIR)/$(GLS_TEST).log; then \
	  grep '^PASS' $(GLS_DIR)/$(GLS_TEST).log; \
	  echo "gls   $$(grep '^cells' $(GLS_DIR)/synth/summary.txt | awk '{print $$2}') cells, $$(cat $(GLS_DIR)/$(GLS_TEST).time) s"; \
	else tail -n 30 $(GLS_DIR)/$(GLS_TEST).log; echo "FAIL gls $(GLS_TEST) (log $(GLS_DIR)/$(GLS_TEST).log)"; exit 1; fi
