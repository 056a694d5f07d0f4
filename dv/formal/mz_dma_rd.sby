[tasks]
limit
requests

[options]
timeout 900
limit: mode prove
limit: depth 12
requests: mode bmc
requests: depth 12

[engines]
limit: smtbmc yices
requests: abc bmc3

[script]
requests: !sed -i 's/MZ_MAX_RD_OUTSTANDING = 32;/MZ_MAX_RD_OUTSTANDING = 4;/' mz_defs.vh
read_verilog -formal -I. mz_fifo.v mz_dma_skid.v mz_dma_split.v mz_dma_rd.v
requests: read_verilog -sv -formal -DMZ_FORMAL_REQUESTS mz_dma_rd_formal.sv
limit: read_verilog -sv -formal mz_dma_rd_formal.sv
hierarchy -top mz_dma_rd_formal
proc
flatten
connect -set probe_outstanding u_dut.outstanding_q
connect -set probe_ar_main u_dut.u_ar.main_valid_q
connect -set probe_ar_spare u_dut.u_ar.spare_valid_q
connect -set probe_ar_spare_id u_dut.u_ar.spare_data_q[75:72]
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
