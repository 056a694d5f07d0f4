# Encode jobs with code-block groups
TOP_TESTS += enc_cbg enc_cbg_preempt_abort
