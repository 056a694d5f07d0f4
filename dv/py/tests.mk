CHECKS += bg_table_check
bg_table_check_CMD := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/py/check_bg_table.py

.PHONY: bg-table
bg-table:
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 scripts/gen_bg_table.py -o rtl/include/mz_bg_table.vh
CHECKS += regs_header_check
regs_header_check_CMD := python3 dv/py/check_regs_header.py

CHECKS += model_check
MODEL_BUILD := $(BUILD)/model
model_check_CMD := mkdir -p $(MODEL_BUILD) && \
  python3 dv/py/mz_vectors.py tables --out $(MODEL_BUILD)/mz_bg_tables.txt && \
  gcc -O2 -std=c99 -Wall -Wextra -Werror -o $(MODEL_BUILD)/model_selftest dv/model/model_selftest.c dv/model/mz_model.c && \
  $(MODEL_BUILD)/model_selftest $(MODEL_BUILD)/mz_bg_tables.txt && \
  gcc -O2 -std=c99 -Wall -Wextra -Werror -shared -fPIC -o $(MODEL_BUILD)/libmz_model.so dv/model/mz_model.c dv/model/mz_dpi.c && \
  OMP_NUM_THREADS=1 python3 dv/py/check_model.py --lib $(MODEL_BUILD)/libmz_model.so \
    --tables $(MODEL_BUILD)/mz_bg_tables.txt --seed $(SEED) && echo "PASS model_check"
