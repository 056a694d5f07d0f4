# Encode jobs with code-block groups
TOP_TESTS += enc_cbg enc_cbg_preempt_abort

# They fail until the encoder leaves out the blocks that are not scheduled (README, known issues)
TOP_KNOWN_FAILS += top_enc_cbg top_enc_cbg_preempt_abort top_enc_random_mix
