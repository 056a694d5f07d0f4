# OPK alone: CBG context writes, rewrites and done pulses
TESTS += opk/opk_ctx
opk_ctx_BENCH := mz_opk_ctx

# OPK alone: CB status records of soft blocks against SOR done pulses, before and after the hard bits
TESTS += opk/opk_soft
opk_soft_BENCH := mz_opk_soft
