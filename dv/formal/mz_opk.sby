[options]
timeout 900
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog -formal -I. mz_crc.v mz_fifo.v mz_opk_wbt.v mz_opk_pack.v mz_opk_ctx.v mz_opk.v
read_verilog -sv -formal mz_opk_formal.sv
hierarchy -top mz_opk_formal
proc
flatten
connect -set probe_record_valid u_dut.record_valid_q
connect -set probe_record_rewrite u_dut.record_rewrite_q
connect -set probe_record_rewritten u_dut.record_rewritten_q
connect -set probe_write_state u_dut.write_state_q
connect -set probe_write_next u_dut.write_next_q
connect -set probe_follow u_dut.follow_q
connect -set probe_follow_queue u_dut.follow_queue_q
connect -set probe_write_kind u_dut.write_kind_q
connect -set probe_block_state u_dut.block_state_q
connect -set probe_block_engine u_dut.block_engine_q
connect -set probe_block_soft u_dut.block_soft_q
connect -set probe_soft_seen u_dut.soft_seen_q
prep -top mz_opk_formal
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/common/mz_crc.v
rtl/common/mz_fifo.v
rtl/ul/mz_opk_wbt.v
rtl/ul/mz_opk_pack.v
rtl/ul/mz_opk_ctx.v
rtl/ul/mz_opk.v
dv/formal/mz_opk_formal.sv
