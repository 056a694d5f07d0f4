[tasks]
limit
requests

[options]
timeout 900
limit: mode prove
limit: depth 2
requests: mode prove
requests: depth 3

[engines]
limit: smtbmc yices
requests: smtbmc yices

[script]
requests: !sed -i 's/MZ_MAX_RD_OUTSTANDING = 32;/MZ_MAX_RD_OUTSTANDING = 4;/' mz_defs.vh
read_verilog -formal -I. mz_fifo.v mz_dma_skid.v mz_dma_split.v mz_dma_rd.v
requests: read_verilog -sv -formal -DMZ_FORMAL_REQUESTS mz_dma_rd_formal.sv
limit: read_verilog -sv -formal mz_dma_rd_formal.sv
hierarchy -top mz_dma_rd_formal
proc
requests: memory_map
flatten
requests: setattr -set keep 1 w:u_dut.*
requests: opt_clean
connect -set probe_outstanding u_dut.outstanding_q
connect -set probe_ar_main u_dut.u_ar.main_valid_q
connect -set probe_ar_spare u_dut.u_ar.spare_valid_q
connect -set probe_ar_spare_id u_dut.u_ar.spare_data_q[75:72]
requests: connect -set probe_pend0 u_dut.g_client[0].u_split.pend_valid_q
requests: connect -set probe_act0 u_dut.g_client[0].u_split.act_valid_q
requests: connect -set probe_last_count0 u_dut.g_client[0].u_last.count_q
requests: connect -set probe_last_ptr0 u_dut.g_client[0].u_last.g_flops.rd_ptr_q
requests: connect -set probe_last0_word0 u_dut.g_client[0].u_last.g_flops.mem[0]
requests: connect -set probe_last0_word1 u_dut.g_client[0].u_last.g_flops.mem[1]
requests: connect -set probe_last0_word2 u_dut.g_client[0].u_last.g_flops.mem[2]
requests: connect -set probe_last0_word3 u_dut.g_client[0].u_last.g_flops.mem[3]
requests: connect -set probe_pend1 u_dut.g_client[1].u_split.pend_valid_q
requests: connect -set probe_act1 u_dut.g_client[1].u_split.act_valid_q
requests: connect -set probe_last_count1 u_dut.g_client[1].u_last.count_q
requests: connect -set probe_last_ptr1 u_dut.g_client[1].u_last.g_flops.rd_ptr_q
requests: connect -set probe_last1_word0 u_dut.g_client[1].u_last.g_flops.mem[0]
requests: connect -set probe_last1_word1 u_dut.g_client[1].u_last.g_flops.mem[1]
requests: connect -set probe_last1_word2 u_dut.g_client[1].u_last.g_flops.mem[2]
requests: connect -set probe_last1_word3 u_dut.g_client[1].u_last.g_flops.mem[3]
requests: connect -set probe_pend2 u_dut.g_client[2].u_split.pend_valid_q
requests: connect -set probe_act2 u_dut.g_client[2].u_split.act_valid_q
requests: connect -set probe_last_count2 u_dut.g_client[2].u_last.count_q
requests: connect -set probe_last_ptr2 u_dut.g_client[2].u_last.g_flops.rd_ptr_q
requests: connect -set probe_last2_word0 u_dut.g_client[2].u_last.g_flops.mem[0]
requests: connect -set probe_last2_word1 u_dut.g_client[2].u_last.g_flops.mem[1]
requests: connect -set probe_last2_word2 u_dut.g_client[2].u_last.g_flops.mem[2]
requests: connect -set probe_last2_word3 u_dut.g_client[2].u_last.g_flops.mem[3]
requests: connect -set probe_r_count u_dut.u_r.count_q
requests: connect -set probe_r_wr_ptr u_dut.u_r.wr_ptr_q
requests: connect -set probe_pend_beats[15:0] u_dut.g_client[0].u_split.pend_beats_q
requests: connect -set probe_pend_beats[31:16] u_dut.g_client[1].u_split.pend_beats_q
requests: connect -set probe_pend_beats[47:32] u_dut.g_client[2].u_split.pend_beats_q
requests: connect -set probe_last_wr_ptr[1:0] u_dut.g_client[0].u_last.wr_ptr_q
requests: connect -set probe_last_wr_ptr[3:2] u_dut.g_client[1].u_last.wr_ptr_q
requests: connect -set probe_last_wr_ptr[5:4] u_dut.g_client[2].u_last.wr_ptr_q
requests: connect -set probe_r_ptr u_dut.u_r.g_flops.rd_ptr_q
requests: connect -set probe_r_word0 u_dut.u_r.g_flops.mem[0]
requests: connect -set probe_r_word1 u_dut.u_r.g_flops.mem[1]
requests: connect -set probe_ar_main_id u_dut.u_ar.main_data_q[75:72]
prep -top mz_dma_rd_formal
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/common/mz_fifo.v
rtl/ul/mz_dma_skid.v
rtl/ul/mz_dma_split.v
rtl/ul/mz_dma_rd.v
dv/formal/mz_dma_rd_formal.sv
