# The descriptor check alone
TESTS += jfe/jfe_check_cbg
jfe_check_cbg_BENCH := mz_jfe_check
