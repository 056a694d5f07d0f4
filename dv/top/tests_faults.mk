# Submission slots behind SQ_HEAD, aborted refused jobs, records at a new CQ_TAIL and the CRC spread
TOP_TESTS += sq_head_reuse sq_head_reuse:e4:-GNUM_ENGINES=4 abort_desc_err cq_retarget:j2:-GJOBS_PER_QUEUE=2 \
  desc_crc_spread
