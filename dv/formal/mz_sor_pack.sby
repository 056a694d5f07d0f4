[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal mz_rrc_rot.v mz_sor_pack.v
read_verilog -sv -formal mz_sor_pack_formal.sv
hierarchy -top mz_sor_pack_formal
proc
flatten
connect -set probe_q0_valid u_dut.q0_valid_q
connect -set probe_q0_strb u_dut.q0_strb_q
connect -set probe_q0_last u_dut.q0_last_q
connect -set probe_q0_offset u_dut.q0_offset_q
connect -set probe_q1_valid u_dut.q1_valid_q
connect -set probe_q1_strb u_dut.q1_strb_q
connect -set probe_q1_last u_dut.q1_last_q
connect -set probe_q1_offset u_dut.q1_offset_q
connect -set probe_q2_valid u_dut.q2_valid_q
connect -set probe_q2_strb u_dut.q2_strb_q
connect -set probe_q2_last u_dut.q2_last_q
connect -set probe_q2_low u_dut.q2_low_q
connect -set probe_out_valid u_dut.out_valid_q
connect -set probe_carry_strb u_dut.carry_strb_q
connect -set probe_flush u_dut.flush_q
prep -top mz_sor_pack_formal
opt_clean -purge

[files]
rtl/ul/mz_rrc_rot.v
rtl/ul/mz_sor_pack.v
dv/formal/mz_sor_pack_formal.sv
