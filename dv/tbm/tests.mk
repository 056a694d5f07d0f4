# TBM alone: code-block groups against the C model
TESTS += tbm/tbm_cbg
tbm_cbg_BENCH := mz_tbm
tbm_cbg_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c

# Stored contexts whose PASSED counts exceed the group size, so that CB_PASSED can exceed C
TESTS += tbm/tbm_cbg_over_counts
tbm_cbg_over_counts_BENCH := mz_tbm
tbm_cbg_over_counts_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c +OVER_COUNTS

# The model's tally of given block results, which the bench uses, against the model's own job run
CHECKS += tbm_tally_check
TBM_BUILD := $(BUILD)/tbm
tbm_tally_check_CMD := mkdir -p $(TBM_BUILD) && \
  python3 dv/py/mz_vectors.py tables --out $(TBM_BUILD)/mz_bg_tables.txt && \
  gcc -O2 -std=c99 -Wall -Wextra -Werror -shared -fPIC -o $(TBM_BUILD)/libmz_model.so dv/model/mz_model.c dv/model/mz_dpi.c -lm && \
  OMP_NUM_THREADS=1 python3 dv/tbm/check_tally.py --lib $(TBM_BUILD)/libmz_model.so --tables $(TBM_BUILD)/mz_bg_tables.txt
