[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
# Staged data plays no part in the count, so the staging FIFO is one bit wide.
!sed -i 's/\.WIDTH(512)/.WIDTH(1)/' mz_hcb_wb.v
read_verilog -formal -I. mz_fifo.v mz_hcb_wb.v
read_verilog -sv -formal mz_hcb_wb_formal.sv
hierarchy -top mz_hcb_wb_formal
proc
flatten
connect -set probe_unreq u_dut.unreq_q
connect -set probe_staged u_dut.stage_count
connect -set probe_settle u_dut.settle_q
connect -set probe_closed u_dut.closed_q
prep -top mz_hcb_wb_formal
setundef -anyseq

[files]
rtl/common/mz_fifo.v
rtl/ul/mz_hcb_wb.v
dv/formal/mz_hcb_wb_formal.sv
