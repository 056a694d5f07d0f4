# COVER POINTS OF THE TOP
TOP_COVER_TESTS := fetch_err outstanding_limits outstanding_limits:q1:+QUEUES=1
TOP_TESTS += $(TOP_COVER_TESTS)

# HARQ write-back held at the outstanding-write limit
TOP_TESTS += harq_slow_writes

# Every test of the block, then its cover points summed over their logs
.PHONY: top-tests cover-points
top_cover_names = $(foreach test,$(TOP_TESTS),$(call top_test_name,$(test)))

top-tests:
	@$(MAKE) -k --no-print-directory BUILD=$(BUILD) $(addprefix sim-,$(filter $(SLOW_FIRST),$(top_cover_names)) \
	  $(filter-out $(SLOW_FIRST),$(top_cover_names)))

# SOR's checker points come from the Verilator runs of make coverage, which are made when missing
cover-points: $$(addprefix $(COV_DIR)/runs/,$$(addsuffix .rc,$$(SOR_COVER_RUNS)))
	@status=0; \
	python3 scripts/cover_points.py --logs $(BUILD)/sim --exclusions dv/coverage/cover_exclusions.txt $(top_cover_names) \
	  || status=1; \
	$(sor_cover_points) || status=1; \
	exit $$status
