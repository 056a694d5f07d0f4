[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -lib -I. mz_rrc_tps.v mz_rrc_walk.v mz_rrc_pack.v mz_lane_buf.v mz_ram_sp.v mz_ram_1r1w.v
read_verilog -formal -I. mz_fifo.v mz_rrc.v mz_hcb_pf.v mz_hcb_wb.v mz_hcb.v mz_dma_hz.v
read_verilog -sv -formal -I. mz_harq_order_formal.sv
hierarchy -top mz_harq_order_formal
cutpoint -blackbox
proc
flatten
connect -set probe_rrc_state u_rrc.state_q
connect -set probe_pf_active u_hcb.u_pf.active_q
connect -set probe_pf_first u_hcb.u_pf.first_q
connect -set probe_tag0 u_hz.g_entry[0].tag_q
connect -set probe_tag1 u_hz.g_entry[1].tag_q
connect -set probe_tag2 u_hz.g_entry[2].tag_q
prep -top mz_harq_order_formal
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/common/mz_fifo.v
rtl/common/mz_lane_buf.v
rtl/common/mz_ram_sp.v
rtl/common/mz_ram_1r1w.v
rtl/ul/mz_rrc.v
rtl/ul/mz_rrc_tps.v
rtl/ul/mz_rrc_walk.v
rtl/ul/mz_rrc_pack.v
rtl/ul/mz_hcb_pf.v
rtl/ul/mz_hcb_wb.v
rtl/ul/mz_hcb.v
rtl/ul/mz_dma_hz.v
dv/formal/mz_harq_order_formal.sv
