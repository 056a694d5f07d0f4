# PLACE AND ROUTE
# make pnr synthesizes the engine at PNR_LANES lanes with the RAM macros, lays it out with the stock
# OpenROAD flow from syn/pnr/config.mk, proves the synthesized and the routed netlists against the
# RTL, and writes the figures to $(BUILD)/pnr/summary.txt. It fails on an open net, a router DRC
# violation, a negative setup or hold slack at WC or BC, or an equivalence check that does not pass.
PNR_LANES := 96
PNR_CORES := 4
PNR_ROUTER := /usr/local/bin/laypnr
PNR_EQUIVALENCE := eqcheck
PNR_EQUIVALENCE_WALL_S := 3600
PNR_RESUME :=

PNR_DIR = $(BUILD)/pnr
PNR_FLOW = $(abspath $(PNR_DIR)/flow)
PNR_RESULTS = $(PNR_FLOW)/results/asap7/mz_dec_engine_$(PNR_LANES)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/mz_dec_engine_$(PNR_LANES)/base
PNR_MACROS := fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
PNR_CELL_LIBS = $(sort $(foreach group,AO INVBUF OA SEQ SIMPLE, \
  $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)))
PNR_MACRO_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
PNR_RTL := rtl/mz_dec_engine.f $(shell sed -n 's/^\(rtl\/.*\.s\?v\)$$/\1/p' rtl/mz_dec_engine.f) \
  $(wildcard rtl/include/*.vh)

.PHONY: pnr

# SYNTHESIS
# The synthesis script runs as in make synth, with the inner stages written for the equivalence
# checks.
$(PNR_DIR)/synth/netlist.v: $(PNR_RTL) syn/mz.sdc tools/synth.tcl
	@echo "synth mz_dec_engine LANES=$(PNR_LANES) for layout"
	@mkdir -p $(PNR_DIR)
	@rm -rf $(PNR_DIR)/synth
	@$(call logged,gatesyn -e \
	  'set argv {$(SYNTH_FLAGS) platform=$(PLATFORM_DIR) sdc=syn/mz.sdc top=mz_dec_engine files=rtl/mz_dec_engine.f out=$(PNR_DIR)/synth parameter=LANES=$(PNR_LANES)}' \
	  'rename synthesize synthesize_plain' \
	  'proc synthesize {args} {synthesize_plain {*}$$args -stages $(PNR_DIR)/synth/stages}' \
	  'source tools/synth.tcl',$(PNR_DIR)/synth.log,pnr synthesis)

# REFERENCE
# The RTL as a flat word-level reference, with the macros kept as boxes
$(PNR_DIR)/ref/ref.v: $(PNR_RTL)
	@mkdir -p $(PNR_DIR)/ref
	@$(call logged,gatesyn ref --top mz_dec_engine $(addprefix --lib ,$(PNR_MACRO_LIBS)) \
	  -D MZ_ASAP7_MACROS -G LANES=$(PNR_LANES) -o $@ --findings $(PNR_DIR)/ref/findings.txt \
	  -f rtl/mz_dec_engine.f,$(PNR_DIR)/ref.log,pnr reference)

# LAYOUT
# The stock flow runs in place from FLOW_HOME, in a work folder of the build. Its own make is
# started without the variables of this one. PNR_RESUME=1 keeps the work folder and goes on from
# the last stage that the flow finished, as after a run that the machine killed. It does not redo
# earlier stages after a change of syn/pnr.
$(PNR_RESULTS)/6_final.gds: $(PNR_DIR)/synth/netlist.v $(wildcard syn/pnr/*)
	@echo "layout mz_dec_engine LANES=$(PNR_LANES) (log in $(PNR_DIR)/flow.log)"
	@$(if $(PNR_RESUME),true,rm -rf $(PNR_FLOW))
	@mkdir -p $(PNR_FLOW)
	@cd $(PNR_FLOW) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/netlist.v) \
	  $(if $(PNR_RESUME),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc) \
	  finish > ../flow.log 2>&1 || \
	  { tail -n 40 ../flow.log; echo "FAIL pnr layout"; exit 1; }

# EQUIVALENCE
# The checker refuses inputs in its working folder and paths through symbolic links, so each job
# runs in a folder of its own with hard-linked copies of its inputs one folder below. The netlist
# must agree whatever value an x of the RTL takes (golden_x: free). Registers are compared from the
# reset on, because a register without partner may else start in a state that the RTL cannot reach.
# $(call pnr_equivalence,FOLDER,NETLIST)
define pnr_equivalence
@echo "equivalence of $(2) with the RTL"
@rm -rf $(1)
@mkdir -p $(1)/in
@cp -l $(PNR_DIR)/ref/ref.v $(PNR_DIR)/ref/ref.v.boxes $(1)/in/
@cp -l $(2) $(1)/in/netlist.v
@cp -al $(PNR_DIR)/synth/stages $(1)/in/stages
@{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: 'mz_dec_engine'"; \
  echo "verilog_design2_top: 'mz_dec_engine'"; \
  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(foreach lib,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "reset: {rst_n: 0}"; \
  echo "reset_cycles: 2"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(PNR_CORES)"; \
  echo "budget_wall_s: $(PNR_EQUIVALENCE_WALL_S)"; \
  echo "report_json: 'report.json'"; \
} > $(1)/job.yaml
@cd $(1) && { $(PNR_EQUIVALENCE) --config job.yaml > check.log 2>&1; echo $$? > exit_code; }
@tail -n 3 $(1)/check.log
endef
pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)

$(PNR_DIR)/equivalence_synthesized/exit_code: $(PNR_DIR)/synth/netlist.v $(PNR_DIR)/ref/ref.v
	$(call pnr_equivalence,$(@D),$<)

$(PNR_DIR)/equivalence_routed/exit_code: $(PNR_RESULTS)/6_final.v $(PNR_DIR)/ref/ref.v \
  $(PNR_DIR)/synth/netlist.v
	$(call pnr_equivalence,$(@D),$<)

$(PNR_RESULTS)/6_final.v: $(PNR_RESULTS)/6_final.gds

# SUMMARY
pnr: $(PNR_RESULTS)/6_final.gds $(PNR_DIR)/equivalence_synthesized/exit_code \
  $(PNR_DIR)/equivalence_routed/exit_code
	@python3 scripts/pnr_summary.py --synthesis $(PNR_DIR)/synth/summary.txt \
	  --signoff $(PNR_REPORTS)/signoff.txt --drc $(PNR_REPORTS)/5_route_drc.rpt \
	  --macros $(PNR_REPORTS)/signoff_macros.txt \
	  --gds $(PNR_RESULTS)/6_final.gds \
	  --equivalence synthesized=$(PNR_DIR)/equivalence_synthesized/exit_code \
	  --equivalence routed=$(PNR_DIR)/equivalence_routed/exit_code \
	  --out $(PNR_DIR)/summary.txt
