# ENCODE MODEL AGAINST PY3GPP
CHECKS += model_dl_check
MODEL_DL_BUILD := $(BUILD)/model_dl
model_dl_check_CMD := mkdir -p $(MODEL_DL_BUILD) && \
  python3 dv/py/mz_vectors.py tables --out $(MODEL_DL_BUILD)/mz_bg_tables.txt && \
  gcc -O2 -std=c99 -Wall -Wextra -Werror -shared -fPIC -o $(MODEL_DL_BUILD)/libmz_model_dl.so \
    dv/model/mz_model.c dv/model/mz_dpi.c dv/model/mz_model_dl.c dv/model/mz_dpi_dl.c -lm && \
  OMP_NUM_THREADS=1 python3 dv/py/check_model_dl.py --lib $(MODEL_DL_BUILD)/libmz_model_dl.so \
    --tables $(MODEL_DL_BUILD)/mz_bg_tables.txt --seed $(SEED)

# TOP-LEVEL ENCODE TESTS
TOP_MODEL_EXTRA += dv/model/mz_model_dl.c dv/model/mz_dpi_dl.c
TOP_TESTS += enc_graphs enc_qm_rv enc_preempt enc_order enc_abort enc_slverr_in enc_slverr_out \
  enc_stop_idle enc_reset_mid enc_random_mix enc_loop enc_back_to_back enc_small:e1:-GNUM_ENGINES=1 \
  enc_small:e4:-GNUM_ENGINES=4 enc_small:l96:-GLANES=96 enc_small:l192:-GLANES=192

# Short test set that the mutants of the encoder and rate matcher must fail
.PHONY: mut-dl
mut-dl: sim-top_enc_graphs sim-top_enc_qm_rv sim-top_enc_abort sim-top_enc_order sim-top_enc_reset_mid sim-top_enc_cbg
top_enc_random_mix_SEED := 5
