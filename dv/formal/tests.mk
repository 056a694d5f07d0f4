# FORMAL PROOFS
# Each proof is a SymbiYosys task: NAME:SBY_FILE:TASK, with TASK empty for a file without tasks.
FORMAL_PROOFS := \
  fifo_flops:dv/formal/mz_fifo.sby:flops \
  fifo_ram:dv/formal/mz_fifo.sby:ram \
  dma_rd_limit:dv/formal/mz_dma_rd.sby:limit \
  dma_rd_requests:dv/formal/mz_dma_rd.sby:requests \
  dma_wr_limit:dv/formal/mz_dma_wr.sby:limit \
  dma_wr_responses:dv/formal/mz_dma_wr.sby:responses \
  dma_wr_reach:dv/formal/mz_dma_wr.sby:reach \
  dma_hz:dv/formal/mz_dma_hz.sby: \
  dsp_sch:dv/formal/mz_dsp_sch.sby: \
  opk:dv/formal/mz_opk.sby: \
  hcb_wb:dv/formal/mz_hcb_wb.sby: \
  harq_order:dv/formal/mz_harq_order.sby: \
  jfe:dv/formal/mz_jfe.sby: \
  sor_pack:dv/formal/mz_sor_pack.sby: \
  tbm_cbg_merge:dv/formal/mz_tbm_cbg_merge.sby:

formal_word = $(word $(2),$(subst :, ,$(1)) -)
formal_name = $(call formal_word,$(1),1)

define FORMAL_RULES
CHECKS += formal_$(call formal_name,$(1))
formal_$(call formal_name,$(1))_CMD = sh dv/formal/prove.sh $(call formal_name,$(1)) \
  $(call formal_word,$(1),2) $(call formal_word,$(1),3) $(BUILD)/formal/$(call formal_name,$(1))
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULES,$(proof))))

# Each proof must fail on a deliberate fault planted in a copy of the RTL.
CHECKS += formal_faults
formal_faults_CMD = python3 dv/formal/faults.py --table dv/formal/faults.tsv --work $(BUILD)/formal/faults

.PHONY: formal
formal: $(foreach proof,$(FORMAL_PROOFS),check-formal_$(call formal_name,$(proof))) check-formal_faults
