[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I. mz_dsp_sch.v
read_verilog -sv -formal mz_dsp_sch_formal.sv
prep -top mz_dsp_sch_formal
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/ul/mz_dsp_sch.v
dv/formal/mz_dsp_sch_formal.sv
