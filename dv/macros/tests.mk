# Engine suites and one top test on the behavioural models of the ASAP7 macros
TESTS += macros/macros_eng_lanes96 macros/macros_eng_sizes macros/macros_top_multi_cb

macros_eng_lanes96_BENCH := mz_dec_engine
macros_eng_lanes96_PRE := $(ENGINE_VECTORS)/eng_lanes96/run.txt $(ENGINE_TABLES)
macros_eng_lanes96_ARGS := +define+MZ_ASAP7_MACROS $(ENGINE_MODEL) +run=$(ENGINE_VECTORS)/eng_lanes96 \
  -G LANES=96 -G HARQ_W=8
$(BUILD)/sim/macros_eng_lanes96.rc: export MZ_BG_TABLES = $(ENGINE_TABLES)

macros_eng_sizes_BENCH := mz_dec_engine
macros_eng_sizes_PRE := $(ENGINE_VECTORS)/eng_sizes/run.txt $(ENGINE_TABLES)
macros_eng_sizes_ARGS := +define+MZ_ASAP7_MACROS $(ENGINE_MODEL) +run=$(ENGINE_VECTORS)/eng_sizes \
  -G LANES=384 -G HARQ_W=8
$(BUILD)/sim/macros_eng_sizes.rc: export MZ_BG_TABLES = $(ENGINE_TABLES)

macros_top_multi_cb_BENCH := mz_ldpc_top
macros_top_multi_cb_PRE = $(TOP_VECTORS)/done
macros_top_multi_cb_ARGS = +define+MZ_ASAP7_MACROS $(TOP_ARGS) +TEST=multi_cb
