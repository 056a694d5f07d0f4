# CQ_TAIL written on a queue halted by a fetch error with a record due, and an abort in the fallback
TOP_TESTS += cq_tail_halt cq_tail_flight ed_abort_switch
