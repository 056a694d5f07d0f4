[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_verilog -formal -I. mz_fifo.v mz_cbg_divide.v mz_jfe_check.v mz_jfe_regs.v mz_jfe.v mz_ram_1r1w_formal.v
read_verilog -sv -formal mz_jfe_formal.sv
hierarchy -top mz_jfe_formal
proc
flatten
memory -nomap
memory_map
connect -set g_probe_queue[0].count u_dut.count_q[0]
connect -set g_probe_queue[1].count u_dut.count_q[1]
connect -set g_probe_queue[2].count u_dut.count_q[2]
connect -set g_probe_queue[3].count u_dut.count_q[3]
connect -set g_probe_queue[4].count u_dut.count_q[4]
connect -set g_probe_queue[5].count u_dut.count_q[5]
connect -set g_probe_queue[6].count u_dut.count_q[6]
connect -set g_probe_queue[7].count u_dut.count_q[7]
connect -set g_probe_queue[0].alloc u_dut.alloc_slot_q[0]
connect -set g_probe_queue[1].alloc u_dut.alloc_slot_q[1]
connect -set g_probe_queue[2].alloc u_dut.alloc_slot_q[2]
connect -set g_probe_queue[3].alloc u_dut.alloc_slot_q[3]
connect -set g_probe_queue[4].alloc u_dut.alloc_slot_q[4]
connect -set g_probe_queue[5].alloc u_dut.alloc_slot_q[5]
connect -set g_probe_queue[6].alloc u_dut.alloc_slot_q[6]
connect -set g_probe_queue[7].alloc u_dut.alloc_slot_q[7]
connect -set g_probe_queue[0].retire u_dut.retire_slot_q[0]
connect -set g_probe_queue[1].retire u_dut.retire_slot_q[1]
connect -set g_probe_queue[2].retire u_dut.retire_slot_q[2]
connect -set g_probe_queue[3].retire u_dut.retire_slot_q[3]
connect -set g_probe_queue[4].retire u_dut.retire_slot_q[4]
connect -set g_probe_queue[5].retire u_dut.retire_slot_q[5]
connect -set g_probe_queue[6].retire u_dut.retire_slot_q[6]
connect -set g_probe_queue[7].retire u_dut.retire_slot_q[7]
connect -set probe_cpl_busy u_dut.cpl_busy_q
connect -set probe_enable u_dut.enable
connect -set probe_occ u_dut.slot_occ
connect -set g_probe_slot[0].fetched u_dut.g_slot[0].g_used.fetched_q
connect -set g_probe_slot[1].fetched u_dut.g_slot[1].g_used.fetched_q
connect -set g_probe_slot[2].fetched u_dut.g_slot[2].g_used.fetched_q
connect -set g_probe_slot[3].fetched u_dut.g_slot[3].g_used.fetched_q
connect -set g_probe_slot[4].fetched u_dut.g_slot[4].g_used.fetched_q
connect -set g_probe_slot[5].fetched u_dut.g_slot[5].g_used.fetched_q
connect -set g_probe_slot[6].fetched u_dut.g_slot[6].g_used.fetched_q
connect -set g_probe_slot[7].fetched u_dut.g_slot[7].g_used.fetched_q
connect -set g_probe_slot[8].fetched u_dut.g_slot[8].g_used.fetched_q
connect -set g_probe_slot[9].fetched u_dut.g_slot[9].g_used.fetched_q
connect -set g_probe_slot[10].fetched u_dut.g_slot[10].g_used.fetched_q
connect -set g_probe_slot[11].fetched u_dut.g_slot[11].g_used.fetched_q
connect -set g_probe_slot[12].fetched u_dut.g_slot[12].g_used.fetched_q
connect -set g_probe_slot[13].fetched u_dut.g_slot[13].g_used.fetched_q
connect -set g_probe_slot[14].fetched u_dut.g_slot[14].g_used.fetched_q
connect -set g_probe_slot[15].fetched u_dut.g_slot[15].g_used.fetched_q
connect -set probe_done u_dut.slot_done
connect -set probe_tag u_dut.slot_tag
connect -set probe_err u_dut.slot_err
connect -set probe_cookie u_dut.slot_cookie
connect -set probe_fifo_count u_dut.u_pending.count_q
connect -set probe_fifo_write u_dut.u_pending.wr_ptr_q
connect -set probe_fifo_read u_dut.u_pending.g_flops.rd_ptr_q
connect -set probe_fifo_ready u_dut.u_pending.push_ready_q
connect -set g_probe_entry[0].entry u_dut.u_pending.g_flops.mem[0]
connect -set g_probe_entry[1].entry u_dut.u_pending.g_flops.mem[1]
connect -set g_probe_entry[2].entry u_dut.u_pending.g_flops.mem[2]
connect -set g_probe_entry[3].entry u_dut.u_pending.g_flops.mem[3]
connect -set probe_desc_busy u_dut.desc_busy_q
connect -set probe_desc_fetch_err u_dut.desc_fetch_err_q
connect -set probe_desc u_dut.desc_q
connect -set probe_desc_queue u_dut.desc_queue_q
connect -set probe_desc_slot u_dut.desc_slot_q
connect -set probe_check_start u_dut.check_start_q
connect -set probe_check_busy u_dut.u_check.busy_q
connect -set probe_check_done u_dut.check_done
connect -set probe_commit u_dut.commit_q
connect -set probe_select_valid u_dut.select_valid_q
connect -set probe_select_queue u_dut.select_queue_q
connect -set probe_aw_addr u_dut.u_regs.aw_addr_q
connect -set probe_cq_tail u_dut.cq_tail_unused
prep -top mz_jfe_formal
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/common/mz_fifo.v
rtl/common/mz_cbg_divide.v
rtl/ul/mz_jfe_check.v
rtl/ul/mz_jfe_regs.v
rtl/ul/mz_jfe.v
dv/formal/mz_ram_1r1w_formal.v
dv/formal/mz_jfe_formal.sv
