# OPK alone: CBG context writes, rewrites and done pulses
TESTS += opk/opk_ctx
opk_ctx_BENCH := mz_opk_ctx
