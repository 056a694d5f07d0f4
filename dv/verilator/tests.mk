# Testbenches built and run by Verilator, the simulator that line and branch coverage will use.
# Each check builds its bench in $(VL_BUILD)/NAME and runs one test there.
VL_BUILD := $(BUILD)/verilator
VL_JOBS := 2
VL_WARN := -Wno-WIDTH -Wno-TIMESCALEMOD -Wno-SYMRSVDWORD
VL_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VERILATOR_SIM := verilator --binary --timing --assert --x-initial unique -j $(VL_JOBS) $(VL_WARN) $(VL_OPT)

# A Verilator binary stops at its first $error by default. The benches count their errors and report them
# at the end, as they do in the simulator, so the limit is raised.
VL_RUN := +verilator+error+limit+100000 +verilator+seed+$(SEED)

# Verilator compiles a .c source as C++, which the model is not, so the model is linked as a library.
VL_MODEL := $(abspath $(VL_BUILD)/model/libmz_model.a)

VL_MODEL_SOURCES := dv/model/mz_model.c dv/model/mz_dpi.c dv/model/mz_model_dl.c dv/model/mz_dpi_dl.c

$(VL_MODEL): $(VL_MODEL_SOURCES) dv/model/mz_model.h dv/model/mz_model_dl.h
	@mkdir -p $(VL_BUILD)/model
	for source in $(VL_MODEL_SOURCES); do \
	  gcc -O2 -std=c99 -Wall -Wextra -Werror -c -o $(VL_BUILD)/model/$$(basename $$source .c).o $$source || exit 1; \
	done
	ar rcs $@ $(addprefix $(VL_BUILD)/model/,$(notdir $(VL_MODEL_SOURCES:.c=.o)))

# Verilator skips a build whose sources and options have not changed.
vl_build = $(VERILATOR_SIM) --Mdir $(VL_BUILD)/$(1) --top-module $(2) -f $(3) $(VL_MODEL) > $(VL_BUILD)/$(1).build.log 2>&1 \
  || { tail -n 40 $(VL_BUILD)/$(1).build.log; echo "FAIL Verilator build of $(2)"; exit 1; }

.PHONY: vl-engine vl-top
vl-engine: $(VL_MODEL)
	@echo "verilator tb_mz_dec_engine"
	@$(call vl_build,engine,tb_mz_dec_engine,dv/engine/tb_mz_dec_engine.f)

vl-top: $(VL_MODEL)
	@echo "verilator tb_mz_ldpc_top"
	@$(call vl_build,top,tb_mz_ldpc_top,dv/top/tb_mz_ldpc_top.f)

# eng_corner's vectors, with every register of the bench and the engine from random values
CHECKS += vl_eng_corner
vl_eng_corner_PRE := vl-engine $(ENGINE_VECTORS)/eng_corner/run.txt $(ENGINE_TABLES)
vl_eng_corner_CMD := MZ_BG_TABLES=$(ENGINE_TABLES) timeout $(SIM_TIMEOUT) $(VL_BUILD)/engine/Vtb_mz_dec_engine \
  +run=$(ENGINE_VECTORS)/eng_corner $(VL_RUN) +verilator+rand+reset+2

# single_cb on the top's coverage build, so that the top bench is built once under Verilator. Its counts go
# to a file of its own and are not merged by make coverage.
CHECKS += vl_top_single_cb
vl_top_single_cb_PRE := cov-build-top $(TOP_VECTORS)/done
vl_top_single_cb_CMD := timeout $(SIM_TIMEOUT) $(COV_DIR)/top/Vtb_mz_ldpc_top +VEC=$(TOP_VECTORS) +BG_TABLES=$(TOP_VECTORS)/bg_tables.txt \
  +TEST=single_cb $(VL_RUN) +verilator+coverage+file+$(VL_BUILD)/top_single_cb.dat
