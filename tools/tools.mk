# SIMULATION
SIM := poppy sim
SIM_FLAGS := --threads 1
SIM_FILES := -f
SIM_TOP := --top
SIM_SEED := --seed

# Random start state for the registers of one module: $(call SIM_RANDOM_STATE,SEED,MODULE)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# ELABORATION CHECK
# Without the chip rules and --no-latches it accepts latches, loops and undriven nets.
ELAB_LINT := gatesyn lint --rules chip --no-latches
ELAB_FILES := -f
ELAB_TOP := --top

# Commands that the targets above need on PATH
TOOL_COMMANDS := poppy gatesyn
