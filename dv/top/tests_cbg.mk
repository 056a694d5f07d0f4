# Code-block-group decode tests of the block
TOP_CBG_TESTS := cbg_retx cbg_groupings cbg_ctx_errors cbg_dr22 cbg_abort cbg_soft_keep cbg_desc_checks
TOP_TESTS += $(TOP_CBG_TESTS)

# They fail until the block has its code-block-group RTL (known-issues list)
TOP_KNOWN_FAILS += $(addprefix top_,$(TOP_CBG_TESTS))
# The decode random mixes whose seeds draw CBG transport blocks fail for the same reason
TOP_KNOWN_FAILS += top_random_mix top_random_mix_s2 top_ed_random_mix_e1 top_ed_random_mix_e4 \
  top_ed_random_mix_l192 top_ed_random_mix_w6 top_ed_random_mix_w7
