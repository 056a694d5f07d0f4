# Ring base writes against the queue's state, and the read depth under slow memory
TOP_TESTS += ring_base reads_max
