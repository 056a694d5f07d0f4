# Code-block-group decode tests of the block
TOP_CBG_TESTS := cbg_retx cbg_groupings cbg_ctx_errors cbg_dr22 cbg_abort cbg_soft_keep cbg_desc_checks
TOP_TESTS += $(TOP_CBG_TESTS)

# Context rewrites, aborts and headers that the tests above do not make, and CBG encode output that
# ends on a beat
TOP_TESTS += cbg_ctx_rules cbg_abort_late
