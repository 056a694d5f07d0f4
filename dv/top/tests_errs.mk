# Split write errors on a shared ID, the CBG context at C = 253, and soft output under write stalls
# in the four-engine build
TOP_TESTS += wr_err_split cbg_c253 soft_stall:e4:-GNUM_ENGINES=4

# The write stalls have not yet made SOR finish a block while its engine's hard bits wait
TOP_KNOWN_FAILS += top_soft_stall_e4
