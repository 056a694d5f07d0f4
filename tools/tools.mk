# SIMULATION
SIM := poppy sim
SIM_FLAGS := --threads 1
SIM_FILES := -f
SIM_TOP := --top
SIM_SEED := --seed
SIM_COMPILE_ONLY := --lint-only

# Ends a run at its first $error, with a failing exit code
SIM_FIRST_ERROR := --stop-after-errors 1

# DPI-C code built as a shared library, named by its path without the .so suffix
SIM_DPI_LIBRARY := -sv_lib

# Folder of compiled benches kept between runs. The simulator keeps none for a bench that has DPI-C
# code or a random start state, and compiles such a bench for every run.
SIM_CACHE := --cache

# Random start state for the registers of one module: $(call SIM_RANDOM_STATE,SEED,MODULE)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# ELABORATION CHECK
# Without the chip rules and --no-latches it accepts latches, loops and undriven nets.
ELAB_LINT := gatesyn lint --rules chip --no-latches
ELAB_FILES := -f
ELAB_TOP := --top
ELAB_PARAM := -G

# SYNTHESIS
# tools/synth.tcl takes its settings as NAME=VALUE words, parameter= once for each top parameter.
# The build uses at most four threads because the machine is shared.
SYNTH := gatesyn tools/synth.tcl
SYNTH_FLAGS := threads=4 effort=medium
# make synth builds at 90 % of the period, so that the netlist keeps a margin for the loads that layout
# buffers, and times the result against the SDC. The layout's synthesis builds at the SDC's period.
SYNTH_MARGIN := period=2344
SYNTH_PLATFORM := platform=
SYNTH_TOP := top=
SYNTH_FILES := files=
SYNTH_SDC := sdc=
SYNTH_OUT := out=
SYNTH_PARAM := parameter=

# Commands that the targets above need on PATH
TOOL_COMMANDS := poppy gatesyn

# Further steps in tools/ each keep their commands in a make include of their own
-include $(sort $(filter-out tools/tools.mk,$(wildcard tools/*.mk)))
