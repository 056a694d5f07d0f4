# Soft output and HARQ_KEEP tests of the block
TOP_SOFT_TESTS := soft_cases soft_decode soft_keep soft_abort soft_traffic soft_offset_63
TOP_TESTS += $(TOP_SOFT_TESTS)

# The early-decision cases of soft_decode use the codewords with a wrong CRC
$(foreach test,$(TOP_SOFT_TESTS),$(eval $(BUILD)/sim/top_$(test).rc: $(TOP_ED_VECTORS)))

# The soft-output port checks of the memory model against made-up beats, each error case required
TESTS += top/soft_map
