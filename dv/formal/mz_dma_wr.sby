[tasks]
limit
responses small
reach small

[options]
timeout 900
limit: mode prove
limit: depth 2
responses: mode bmc
responses: depth 13
reach: mode cover
reach: depth 13
reach: skip 12
reach: vcd off

[engines]
limit: smtbmc yices
small: smtbmc bitwuzla

[script]
small: !sed -i 's/MZ_MAX_WR_OUTSTANDING = 16;/MZ_MAX_WR_OUTSTANDING = 2;/; s/MZ_MAX_BURST = 64;/MZ_MAX_BURST = 4;/' mz_defs.vh
read_verilog -formal -I. mz_ram_1r1w.v mz_fifo.v mz_dma_skid.v mz_dma_split.v mz_dma_wr.v
limit: read_verilog -sv -formal mz_dma_wr_formal.sv
small: read_verilog -sv -formal -DMZ_FORMAL_RESPONSES mz_dma_wr_formal.sv
hierarchy -top mz_dma_wr_formal
proc
flatten
connect -set probe_outstanding u_dut.outstanding_q
connect -set probe_aw_main u_dut.u_aw.main_valid_q
connect -set probe_aw_spare u_dut.u_aw.spare_valid_q
connect -set probe_b_count u_dut.u_b.count_q
prep -top mz_dma_wr_formal
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/include/mz_defs.vh
rtl/common/mz_ram_1r1w.v
rtl/common/mz_fifo.v
rtl/ul/mz_dma_skid.v
rtl/ul/mz_dma_split.v
rtl/ul/mz_dma_wr.v
dv/formal/mz_dma_wr_formal.sv
