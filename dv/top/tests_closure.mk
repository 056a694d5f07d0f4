# Ring base writes against the queue's state, and the read depth under slow memory
TOP_TESTS += ring_base reads_max


# A queue-0 encode job now waits for the loader to begin every block of the one before it, so the four
# one-block queue-0 jobs of reads_max no longer hold their input reads together (see the known-issues list)
TOP_KNOWN_FAILS += top_reads_max
