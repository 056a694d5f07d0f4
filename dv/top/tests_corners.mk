# CQ_TAIL written on a queue halted by a fetch error with a record due, and an abort in the fallback
TOP_TESTS += cq_tail_halt ed_abort_switch

# No CB status record is written for a block aborted in its fallback (known-issues list of the README)
TOP_KNOWN_FAILS += top_ed_abort_switch
