# Encode jobs with code-block groups
TOP_TESTS += enc_cbg enc_cbg_preempt_abort

# The block does not yet refuse CBG descriptors with codes 13 to 16 (README, known issues)
TOP_KNOWN_FAILS += top_enc_cbg
