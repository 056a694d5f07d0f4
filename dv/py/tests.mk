CHECKS += bg_table_check
bg_table_check_CMD := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/py/check_bg_table.py

.PHONY: bg-table
bg-table:
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 scripts/gen_bg_table.py -o rtl/include/mz_bg_table.vh
CHECKS += regs_header_check
regs_header_check_CMD := python3 dv/py/check_regs_header.py
