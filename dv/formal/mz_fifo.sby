[tasks]
flops
ram

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
flops: read_verilog -formal mz_fifo.v
ram: read_verilog -formal mz_ram_1r1w_formal.v mz_fifo.v
read_verilog -sv -formal mz_fifo_formal.sv
flops: chparam -set DEPTH 4 -set WIDTH 8 mz_fifo_formal
ram: chparam -set DEPTH 4 -set WIDTH 1025 -set MARKER 1 mz_fifo_formal
prep -top mz_fifo_formal

[files]
rtl/common/mz_fifo.v
dv/formal/mz_ram_1r1w_formal.v
dv/formal/mz_fifo_formal.sv
