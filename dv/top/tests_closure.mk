# Ring base writes against the queue's state, and the read depth under slow memory
TOP_TESTS += ring_base reads_max

# The port checker bound in the RTL still takes every AXI4-Lite write response to be OKAY, so it
# fails each refused base write of ring_base
TOP_KNOWN_FAILS += top_ring_base
