[options]
timeout 900
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# The merge holds no state, so step 0 covers every input and the induction is immediate.
read_verilog -formal -I. mz_tbm_cbg_merge.v
read_verilog -sv -formal mz_tbm_cbg_merge_formal.sv
prep -top mz_tbm_cbg_merge_formal

[files]
rtl/include/mz_defs.vh
rtl/ul/mz_tbm_cbg_merge.v
dv/formal/mz_tbm_cbg_merge_formal.sv
