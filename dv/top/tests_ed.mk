# Early-decision tests of the block
TOP_ED_TESTS := ed_queues ed_queues:e1:-GNUM_ENGINES=1 ed_crc_fallback ed_limit ed_reenable_cap ed_abort_pass ed_abort_fallback \
  ed_random_mix ed_random_mix:e1:-GNUM_ENGINES=1,+ROUNDS=4 ed_random_mix:e3:-GNUM_ENGINES=3,+ROUNDS=4 \
  ed_random_mix:e4:-GNUM_ENGINES=4,+ROUNDS=4 \
  ed_random_mix:l96:-GLANES=96,+ROUNDS=4 ed_random_mix:l192:-GLANES=192,+ROUNDS=4 \
  ed_random_mix:w6:-GLLR_W=6,-GHARQ_W=6,+ROUNDS=4 ed_random_mix:w7:-GLLR_W=7,-GHARQ_W=7,+ROUNDS=4 perf_latency_ed \
  perf_latency_ed_soft
TOP_TESTS += $(TOP_ED_TESTS)

# Codewords with a wrong CRC, written next to the other vectors
TOP_ED_VECTORS := $(TOP_VECTORS)/crcbad.done

top_ed_vectors = python3 dv/py/top_ed_vectors.py --out $(TOP_VECTORS) > $(TOP_VECTORS)/crcbad.log

$(TOP_ED_VECTORS): $(TOP_VECTORS)/done dv/py/top_ed_vectors.py dv/tests/cases/top_cases.txt
	$(top_ed_vectors)
	touch $@

top_ed_word = $(subst :, ,$(1))
top_ed_name = top_$(firstword $(call top_ed_word,$(1)))$(if $(word 2,$(call top_ed_word,$(1))),_$(word 2,$(call top_ed_word,$(1))))
$(foreach test,$(TOP_ED_TESTS),$(eval $(BUILD)/sim/$(call top_ed_name,$(test)).rc: $(TOP_ED_VECTORS)))
TOP_MIX_TESTS += top_ed_random_mix top_ed_random_mix_e1 top_ed_random_mix_e3 top_ed_random_mix_e4 top_ed_random_mix_l96 \
  top_ed_random_mix_l192 top_ed_random_mix_w6 top_ed_random_mix_w7
top_ed_random_mix_SEED := 11
top_ed_random_mix_e1_SEED := 13
top_ed_random_mix_e3_SEED := 37
top_ed_random_mix_e4_SEED := 17
top_ed_random_mix_l96_SEED := 19
top_ed_random_mix_l192_SEED := 23
top_ed_random_mix_w6_SEED := 29
top_ed_random_mix_w7_SEED := 31

