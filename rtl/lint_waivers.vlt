`verilator_config

// The shared definitions are included whole and every unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/mz_defs.vh"
