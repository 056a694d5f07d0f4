# TBM alone: code-block groups against the bench's reference
TESTS += tbm/tbm_cbg
tbm_cbg_BENCH := mz_tbm
