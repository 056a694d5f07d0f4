[options]
timeout 900
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_verilog -formal mz_dma_hz.v mz_dma_split.v
read_verilog -sv -formal mz_dma_hz_formal.sv
hierarchy -top mz_dma_hz_formal
proc
flatten
connect -set probe_tag0 u_hz.g_entry[0].tag_q
connect -set probe_tag1 u_hz.g_entry[1].tag_q
connect -set probe_beats0 u_hz.g_entry[0].beats_q
connect -set probe_beats1 u_hz.g_entry[1].beats_q
connect -set probe_pend_valid u_split.pend_valid_q
connect -set probe_pend_step u_split.pend_step_q
connect -set probe_pend_open u_split.g_hz.pend_open_q
connect -set probe_pend_mask u_split.pend_mask_q
connect -set probe_pend_addr u_split.pend_addr_q
connect -set probe_pend_area u_split.g_hz.pend_area_q
connect -set probe_pend_beats u_split.pend_beats_q
connect -set probe_pend_end_low u_split.g_hz.pend_end_low_q
connect -set probe_pend_end u_split.g_hz.pend_end_q
connect -set probe_act_valid u_split.act_valid_q
connect -set probe_act_mask u_split.act_mask_q
prep -top mz_dma_hz_formal
setundef -anyseq

[files]
rtl/ul/mz_dma_hz.v
rtl/ul/mz_dma_split.v
dv/formal/mz_dma_hz_formal.sv
