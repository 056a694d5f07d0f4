TOP_TESTS += harq_hazard_hold harq_hazard_shift abort_decode_seen:l384:+LAYER_SPAN=$$(GAPS_LAYER_SPAN) \
  abort_walk_seen single_cb:e3:-GNUM_ENGINES=3

# The abort bound is the longest layer of the schedule model, first read to last write, for the
# aborted block (BG1, Zc 384, termination off) at 384 lanes. It is worked out when the test runs.
GAPS_LAYER_SPAN = $(eval GAPS_LAYER_SPAN := $(shell python3 dv/py/mz_layer_span.py --bg 1 --zc 384 --lanes 384 --term 0))$(GAPS_LAYER_SPAN)

# Engine counts other than the default, for the output packer's engine choice
.PHONY: mut-engine-counts
mut-engine-counts: sim-top_single_cb_e3 sim-top_multi_cb_e1 sim-top_single_cb_e4
