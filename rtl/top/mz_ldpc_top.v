// Top level of the LDPC block: job front end, uplink receive path, decoder engines and DMA.
module mz_ldpc_top #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter LLR_W = 8,
    parameter HARQ_W = 8,
    parameter JOBS_PER_QUEUE = 4
) (
    input  wire         clk,
    input  wire         rst_n,

    // LLR INGRESS
    input  wire         s_axis_llr_tvalid,
    output wire         s_axis_llr_tready,
    input  wire [511:0] s_axis_llr_tdata,
    input  wire [  7:0] s_axis_llr_tuser,
    input  wire         s_axis_llr_tlast,

    // AXI4 MASTER
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    // AXI4-LITE SLAVE
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 11:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 11:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,

    // INTERRUPTS
    output wire [  7:0] irq
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
`include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CBP_W = MZ_CBP_W;
  localparam IB_W = LANES * HARQ_W;

  // JOB FRONT END OUTPUTS
  wire                         mz_jfe_rdreq_valid;
  wire [                 63:0] mz_jfe_rdreq_addr;
  wire [                 15:0] mz_jfe_rdreq_beats;
  wire                         mz_jfe_rdreq_first;
  wire                         mz_jfe_rd_ready;
  wire                         mz_jfe_job_valid;
  wire [                  5:0] mz_jfe_job_id;
  wire [                  7:0] mz_jfe_job_err;
  wire [                511:0] mz_jfe_job_desc;
  wire [                  7:0] mz_jfe_job_sched;
  wire                         mz_jfe_ctx_valid;
  wire [                  5:0] mz_jfe_ctx_job;
  wire                         mz_jfe_ctx_err;
  wire [        MZ_X_USED-1:0] mz_jfe_ctx_rec;
  wire [                  7:0] mz_jfe_abort;
  wire                         mz_jfe_stop;
  wire                         mz_jfe_discard;
  wire                         mz_jfe_drain_clear;
  wire [                  2:0] mz_jfe_drain_index;
  wire                         mz_jfe_done_ready;
  wire                         mz_jfe_cpl_valid;
  wire [                 63:0] mz_jfe_cpl_addr;
  wire [                  2:0] mz_jfe_cpl_queue;
  wire [                  5:0] mz_jfe_cpl_job;
  wire [                511:0] mz_jfe_cpl_rec;
  wire [          MZ_XW_W-1:0] mz_jfe_cpl_ctx;

  // DISPATCHER OUTPUTS
  wire                         mz_dsp_held;
  wire [                  7:0] mz_dsp_held_tag;
  wire                         mz_dsp_closed;
  wire [                  7:0] mz_dsp_drain_valid;
  wire [                 63:0] mz_dsp_drain_tag;
  wire [                127:0] mz_dsp_drain_count;
  wire                         mz_dsp_idle;
  wire                         mz_dsp_cbq_valid;
  wire [                  5:0] mz_dsp_cbq_job;
  wire [                  7:0] mz_dsp_cbq_cb;
  wire                         mz_dsp_cbp_ready;
  wire                         mz_dsp_drop_valid;
  wire [                  5:0] mz_dsp_drop_job;
  wire [                  7:0] mz_dsp_drop_cb;
  wire                         mz_dsp_rx_valid;
  wire [                511:0] mz_dsp_rx_data;
  wire                         mz_dsp_rx_last;
  wire [           CBP_W-1:0] mz_dsp_rx_prm;
  wire [                  2:0] mz_dsp_rx_buf;
  wire                         unused_dsp_rx_drop;  // the dispatcher itself releases dropped blocks
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_valid;
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_bg;
  wire [    NUM_ENGINES*9-1:0] mz_dsp_eng_cmd_zc;
  wire [   NUM_ENGINES*16-1:0] mz_dsp_eng_cmd_kp;
  wire [    NUM_ENGINES*2-1:0] mz_dsp_eng_cmd_crc_sel;
  wire [    NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_max_iter;
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_term_en;
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_ed_en;
  wire [    NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_ed_limit;
  wire [   NUM_ENGINES*10-1:0] mz_dsp_eng_cmd_t0;
  wire [    NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_td;
  wire [    NUM_ENGINES*3-1:0] mz_dsp_eng_cmd_offset;
  wire [    NUM_ENGINES*7-1:0] mz_dsp_eng_cmd_cover_cols;
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_soft_en;
  wire [   NUM_ENGINES*16-1:0] mz_dsp_eng_cmd_ncb;
  wire [      NUM_ENGINES-1:0] mz_dsp_eng_abort;
  wire [ NUM_ENGINES*IB_W-1:0] mz_dsp_eng_ib_rd_data;
  wire [    NUM_ENGINES*6-1:0] mz_dsp_eng_job;
  wire [    NUM_ENGINES*8-1:0] mz_dsp_eng_cb;
  wire [NUM_ENGINES*CBP_W-1:0] mz_dsp_eng_prm;

  // TRANSPORT-BLOCK MANAGER OUTPUTS
  wire                         mz_tbm_cbq_ready;
  wire                         mz_tbm_cbp_valid;
  wire [           CBP_W-1:0] mz_tbm_cbp_prm;
  wire                         mz_tbm_cbw_ready;
  wire                         mz_tbm_done_valid;
  wire [                  5:0] mz_tbm_done_job;
  wire [                511:0] mz_tbm_done_rec;
  wire [          MZ_XW_W-1:0] mz_tbm_done_ctx;
  wire                         mz_tbm_idle;

  // RATE RECOVERY OUTPUTS
  wire                         mz_rrc_rx_ready;
  wire                         mz_rrc_ib_wr_en;
  wire [                  2:0] mz_rrc_ib_wr_buf;
  wire [                  8:0] mz_rrc_ib_wr_addr;
  wire [             IB_W-1:0] mz_rrc_ib_wr_data;
  wire                         mz_rrc_cb_done_valid;
  wire [                  2:0] mz_rrc_cb_done_buf;
  wire                         mz_rrc_pf_valid;
  wire [           CBP_W-1:0] mz_rrc_pf_prm;
  wire                         mz_rrc_walk_valid;
  wire [           CBP_W-1:0] mz_rrc_walk_prm;
  wire                         mz_rrc_chk_valid;
  wire [        64*HARQ_W-1:0] mz_rrc_chk_new;
  wire [                 63:0] mz_rrc_chk_cov;
  wire [                 63:0] mz_rrc_chk_fill;
  wire [                 63:0] mz_rrc_chk_zero;
  wire [                  9:0] mz_rrc_chk_index;
  wire                         mz_rrc_chk_first;
  wire                         mz_rrc_chk_last;
  wire                         mz_rrc_chk_stride;
  wire                         mz_rrc_chk_stride_last;
  wire                         mz_rrc_chk_read;
  wire                         mz_rrc_chk_harq;
  wire [                 12:0] mz_rrc_chk_meta;
  wire                         mz_rrc_dec_ready;
  wire                         mz_rrc_idle;

  // HARQ COMBINER OUTPUTS
  wire                         mz_hcb_pf_ready;
  wire                         mz_hcb_walk_ready;
  wire                         mz_hcb_chk_ready;
  wire                         mz_hcb_dec_valid;
  wire [        64*HARQ_W-1:0] mz_hcb_dec_data;
  wire                         mz_hcb_dec_first;
  wire                         mz_hcb_dec_last;
  wire                         mz_hcb_dec_final;
  wire [                 12:0] mz_hcb_dec_meta;
  wire                         mz_hcb_verdict_valid;
  wire                         mz_hcb_verdict_redo;
  wire                         mz_hcb_rdreq_valid;
  wire [                 63:0] mz_hcb_rdreq_addr;
  wire [                 15:0] mz_hcb_rdreq_beats;
  wire                         mz_hcb_rdreq_first;
  wire [                 15:0] mz_hcb_rdreq_area;
  wire                         mz_hcb_rd_ready;
  wire                         mz_hcb_wrreq_valid;
  wire [                 63:0] mz_hcb_wrreq_addr;
  wire [                 15:0] mz_hcb_wrreq_beats;
  wire [                  3:0] mz_hcb_wrreq_id;
  wire [                 15:0] mz_hcb_wrreq_tag;
  wire                         mz_hcb_wrreq_last;
  wire                         mz_hcb_wr_valid;
  wire [                511:0] mz_hcb_wr_data;
  wire [                 63:0] mz_hcb_wr_strb;
  wire                         mz_hcb_hz_valid;
  wire [                 63:0] mz_hcb_hz_addr;
  wire [                 15:0] mz_hcb_hz_bytes;
  wire [                 15:0] mz_hcb_hz_tag;
  wire                         mz_hcb_wb_valid;
  wire [                  5:0] mz_hcb_wb_job;
  wire [                  7:0] mz_hcb_wb_cb;
  wire                         mz_hcb_wb_rd_err;
  wire                         mz_hcb_wb_wr_err;
  wire                         mz_hcb_idle;

  // OUTPUT PACKER OUTPUTS
  wire [      NUM_ENGINES-1:0] mz_opk_hb_ready;
  wire [      NUM_ENGINES-1:0] mz_opk_res_ready;
  wire                         mz_opk_cbw_valid;
  wire [                  5:0] mz_opk_cbw_job;
  wire [                  7:0] mz_opk_cbw_cb;
  wire                         mz_opk_cbw_pass;
  wire [                  7:0] mz_opk_cbw_iter;
  wire                         mz_opk_cbw_fallback;
  wire                         mz_opk_cbw_aborted;
  wire [                 23:0] mz_opk_cbw_tbcrc;
  wire                         mz_opk_werr_valid;
  wire [                  5:0] mz_opk_werr_job;
  wire                         mz_opk_cpl_ready;
  wire                         mz_opk_cpl_done_valid;
  wire [                  2:0] mz_opk_cpl_done_queue;
  wire                         mz_opk_cpl_done_err;
  wire                         mz_opk_wrreq_valid;
  wire [                 63:0] mz_opk_wrreq_addr;
  wire [                 15:0] mz_opk_wrreq_beats;
  wire [                  3:0] mz_opk_wrreq_id;
  wire [                 15:0] mz_opk_wrreq_tag;
  wire                         mz_opk_wr_valid;
  wire [                511:0] mz_opk_wr_data;
  wire [                 63:0] mz_opk_wr_strb;
  wire                         unused_opk_wr_last;  // the DMA counts beats per request
  wire                         mz_opk_idle;

  // SOFT-OUTPUT RATE MATCHER OUTPUTS
  wire [      NUM_ENGINES-1:0] mz_sor_so_ready;
  wire [      NUM_ENGINES-1:0] mz_sor_done;
  wire                         mz_sor_urgent;
  wire                         mz_sor_wrreq_valid;
  wire [                 63:0] mz_sor_wrreq_addr;
  wire [                 15:0] mz_sor_wrreq_beats;
  wire [                  3:0] mz_sor_wrreq_id;
  wire [                 15:0] mz_sor_wrreq_tag;
  wire                         mz_sor_wr_valid;
  wire [                511:0] mz_sor_wr_data;
  wire [                 63:0] mz_sor_wr_strb;
  wire                         mz_sor_idle;

  // ENGINE OUTPUTS
  wire [      NUM_ENGINES-1:0] mz_eng_cmd_ready;
  wire [      NUM_ENGINES-1:0] mz_eng_ib_rd_en;
  wire [    NUM_ENGINES*9-1:0] mz_eng_ib_rd_addr;
  wire [      NUM_ENGINES-1:0] mz_eng_hb_valid;
  wire [  NUM_ENGINES*128-1:0] mz_eng_hb_data;
  wire [    NUM_ENGINES*8-1:0] mz_eng_hb_nbits;
  wire [      NUM_ENGINES-1:0] mz_eng_hb_last;
  wire [      NUM_ENGINES-1:0] mz_eng_res_valid;
  wire [      NUM_ENGINES-1:0] mz_eng_res_pass;
  wire [      NUM_ENGINES-1:0] mz_eng_res_crc_ok;
  wire [      NUM_ENGINES-1:0] mz_eng_res_syn_zero;
  wire [      NUM_ENGINES-1:0] mz_eng_res_fallback;
  wire [      NUM_ENGINES-1:0] mz_eng_res_aborted;
  wire [    NUM_ENGINES*8-1:0] mz_eng_res_iter;
  wire [    NUM_ENGINES*8-1:0] mz_eng_res_ed_iter;
  wire [   NUM_ENGINES*24-1:0] mz_eng_res_crc;
  wire [   NUM_ENGINES*32-1:0] mz_eng_res_app_writes;
  wire [   NUM_ENGINES*32-1:0] mz_eng_res_decided_sum;
  wire [      NUM_ENGINES-1:0] unused_eng_iter_start;
  wire [      NUM_ENGINES-1:0] unused_eng_iter_done;
  wire [      NUM_ENGINES-1:0] mz_eng_so_valid;
  wire [  NUM_ENGINES*512-1:0] mz_eng_so_data;
  wire [   NUM_ENGINES*16-1:0] mz_eng_so_k;
  wire [    NUM_ENGINES*7-1:0] mz_eng_so_count;
  wire [      NUM_ENGINES-1:0] mz_eng_so_last;
  wire [      NUM_ENGINES-1:0] mz_eng_busy;

  // DMA OUTPUTS
  wire [                  2:0] mz_dma_rdreq_ready;
  wire [                  2:0] mz_dma_rd_valid;
  wire [                511:0] mz_dma_rd_data;
  wire                         mz_dma_rd_err;
  wire                         mz_dma_rd_last;
  wire [                  3:0] mz_dma_wrreq_ready;
  wire [                  3:0] mz_dma_wrreq_issued;
  wire [                  3:0] mz_dma_wr_ready;
  wire [                  3:0] mz_dma_wrrsp_valid;
  wire [                 15:0] mz_dma_wrrsp_tag;
  wire                         mz_dma_wrrsp_err;
  wire                         mz_dma_hz_ready;
  wire                         mz_dma_rd_resp_err;
  wire                         mz_dma_wr_resp_err;
  wire                         mz_dma_idle;

  // ENCODER OUTPUTS
  wire                         mz_enc_rdreq_valid;
  wire [                 63:0] mz_enc_rdreq_addr;
  wire [                 15:0] mz_enc_rdreq_beats;
  wire                         mz_enc_rdreq_first;
  wire                         mz_enc_rd_ready;
  wire                         mz_enc_cw_wr_en;
  wire                         mz_enc_cw_wr_buf;
  wire [                  6:0] mz_enc_cw_wr_col;
  wire [                383:0] mz_enc_cw_wr_data;
  wire                         mz_enc_cb_valid;
  wire                         mz_enc_cb_buf;
  wire [                  5:0] mz_enc_cb_job;
  wire [                  7:0] mz_enc_cb_cb;
  wire                         mz_enc_cb_first;
  wire                         mz_enc_cb_last;
  wire                         mz_enc_cb_bg;
  wire [                  8:0] mz_enc_cb_zc;
  wire [                 15:0] mz_enc_cb_kp;
  wire [                 15:0] mz_enc_cb_k;
  wire [                 15:0] mz_enc_cb_ncb;
  wire [                 15:0] mz_enc_cb_e;
  wire [                  3:0] mz_enc_cb_qm;
  wire [                  1:0] mz_enc_cb_rv;
  wire [                 63:0] mz_enc_cb_out_addr;
  wire [                 31:0] mz_enc_cb_bit_offset;
  wire                         mz_enc_cb_skip;
  wire                         mz_enc_cb_end;
  wire [                  7:0] mz_enc_cb_num_cb;
  wire [                 23:0] mz_enc_cb_tb_crc;
  wire                         mz_enc_cb_in_rd_err;
  wire                         mz_enc_idle;

  // RATE MATCHER OUTPUTS
  wire [                  1:0] mz_rmt_cw_free;
  wire                         mz_rmt_cb_ready;
  wire                         mz_rmt_wrreq_valid;
  wire [                 63:0] mz_rmt_wrreq_addr;
  wire [                 15:0] mz_rmt_wrreq_beats;
  wire [                  3:0] mz_rmt_wrreq_id;
  wire [                 15:0] mz_rmt_wrreq_tag;
  wire                         mz_rmt_wr_valid;
  wire [                511:0] mz_rmt_wr_data;
  wire [                 63:0] mz_rmt_wr_strb;
  wire                         mz_rmt_done_valid;
  wire [                  5:0] mz_rmt_done_job;
  wire [                511:0] mz_rmt_done_rec;
  wire                         mz_rmt_idle;
  wire                         mz_jfe_enc_done_ready;

  // JOB FRONT END
  mz_jfe #(
      .NUM_ENGINES   (NUM_ENGINES),
      .LANES         (LANES),
      .LLR_W         (LLR_W),
      .HARQ_W        (HARQ_W),
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
  ) u_jfe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .irq                    (irq),
      .mz_jfe_rdreq_valid_o   (mz_jfe_rdreq_valid),
      .mz_jfe_rdreq_ready_i   (mz_dma_rdreq_ready[0]),
      .mz_jfe_rdreq_addr_o    (mz_jfe_rdreq_addr),
      .mz_jfe_rdreq_beats_o   (mz_jfe_rdreq_beats),
      .mz_jfe_rdreq_first_o   (mz_jfe_rdreq_first),
      .mz_jfe_rd_valid_i      (mz_dma_rd_valid[0]),
      .mz_jfe_rd_ready_o      (mz_jfe_rd_ready),
      .mz_jfe_rd_data_i       (mz_dma_rd_data),
      .mz_jfe_rd_err_i        (mz_dma_rd_err),
      .mz_jfe_rd_last_i       (mz_dma_rd_last),
      .mz_jfe_job_valid_o     (mz_jfe_job_valid),
      .mz_jfe_job_id_o        (mz_jfe_job_id),
      .mz_jfe_job_err_o       (mz_jfe_job_err),
      .mz_jfe_job_desc_o      (mz_jfe_job_desc),
      .mz_jfe_job_sched_o     (mz_jfe_job_sched),
      .mz_jfe_abort_o         (mz_jfe_abort),
      .mz_jfe_stop_o          (mz_jfe_stop),
      .mz_jfe_discard_o       (mz_jfe_discard),
      .mz_jfe_drain_clear_o   (mz_jfe_drain_clear),
      .mz_jfe_drain_index_o   (mz_jfe_drain_index),
      .mz_jfe_done_valid_i    (mz_tbm_done_valid),
      .mz_jfe_done_ready_o    (mz_jfe_done_ready),
      .mz_jfe_done_job_i      (mz_tbm_done_job),
      .mz_jfe_done_rec_i      (mz_tbm_done_rec),
      .mz_jfe_done_ctx_i      (mz_tbm_done_ctx),
      .mz_jfe_ctx_valid_o     (mz_jfe_ctx_valid),
      .mz_jfe_ctx_job_o       (mz_jfe_ctx_job),
      .mz_jfe_ctx_err_o       (mz_jfe_ctx_err),
      .mz_jfe_ctx_rec_o       (mz_jfe_ctx_rec),
      .mz_jfe_enc_done_valid_i(mz_rmt_done_valid),
      .mz_jfe_enc_done_ready_o(mz_jfe_enc_done_ready),
      .mz_jfe_enc_done_job_i  (mz_rmt_done_job),
      .mz_jfe_enc_done_rec_i  (mz_rmt_done_rec),
      .mz_jfe_cpl_valid_o     (mz_jfe_cpl_valid),
      .mz_jfe_cpl_ready_i     (mz_opk_cpl_ready),
      .mz_jfe_cpl_addr_o      (mz_jfe_cpl_addr),
      .mz_jfe_cpl_queue_o     (mz_jfe_cpl_queue),
      .mz_jfe_cpl_job_o       (mz_jfe_cpl_job),
      .mz_jfe_cpl_rec_o       (mz_jfe_cpl_rec),
      .mz_jfe_cpl_ctx_o       (mz_jfe_cpl_ctx),
      .mz_jfe_cpl_done_valid_i(mz_opk_cpl_done_valid),
      .mz_jfe_cpl_done_queue_i(mz_opk_cpl_done_queue),
      .mz_jfe_cpl_done_err_i  (mz_opk_cpl_done_err),
      .mz_jfe_drain_valid_i   (mz_dsp_drain_valid),
      .mz_jfe_drain_tag_i     (mz_dsp_drain_tag),
      .mz_jfe_drain_count_i   (mz_dsp_drain_count),
      .mz_jfe_held_i          (mz_dsp_held),
      .mz_jfe_held_tag_i      (mz_dsp_held_tag),
      .mz_jfe_closed_i        (mz_dsp_closed),
      .mz_jfe_cbw_valid_i     (mz_opk_cbw_valid && mz_tbm_cbw_ready),
      .mz_jfe_cbw_pass_i      (mz_opk_cbw_pass),
      .mz_jfe_cbw_aborted_i   (mz_opk_cbw_aborted),
      .mz_jfe_wb_valid_i      (mz_hcb_wb_valid),
      .mz_jfe_wb_rd_err_i     (mz_hcb_wb_rd_err),
      .mz_jfe_wb_wr_err_i     (mz_hcb_wb_wr_err),
      .mz_jfe_werr_valid_i    (mz_opk_werr_valid),
      .mz_jfe_axi_err_i       ({mz_dma_wr_resp_err, mz_dma_rd_resp_err}),
      .mz_jfe_dma_idle_i      (mz_dma_idle),
      .mz_jfe_dsp_idle_i      (mz_dsp_idle),
      .mz_jfe_rrc_idle_i      (mz_rrc_idle),
      .mz_jfe_hcb_idle_i      (mz_hcb_idle),
      .mz_jfe_tbm_idle_i      (mz_tbm_idle),
      .mz_jfe_opk_idle_i      (mz_opk_idle && mz_sor_idle),  // output side, SOR included
      .mz_jfe_eng_idle_i      (!(|mz_eng_busy)),
      .mz_jfe_enc_idle_i      (mz_enc_idle),
      .mz_jfe_rmt_idle_i      (mz_rmt_idle)
  );

  // DISPATCHER
  mz_dsp #(
      .NUM_ENGINES   (NUM_ENGINES),
      .LANES         (LANES),
      .HARQ_W        (HARQ_W),
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE),
      .CBP_W         (CBP_W)
  ) u_dsp (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axis_llr_tvalid          (s_axis_llr_tvalid),
      .s_axis_llr_tready          (s_axis_llr_tready),
      .s_axis_llr_tdata           (s_axis_llr_tdata),
      .s_axis_llr_tuser           (s_axis_llr_tuser),
      .s_axis_llr_tlast           (s_axis_llr_tlast),
      .mz_dsp_job_valid_i         (mz_jfe_job_valid),
      .mz_dsp_job_id_i            (mz_jfe_job_id),
      .mz_dsp_job_err_i           (mz_jfe_job_err),
      .mz_dsp_job_desc_i          (mz_jfe_job_desc),
      .mz_dsp_job_sched_i         (mz_jfe_job_sched),
      .mz_dsp_abort_i             (mz_jfe_abort),
      .mz_dsp_stop_i              (mz_jfe_stop),
      .mz_dsp_discard_i           (mz_jfe_discard),
      .mz_dsp_drain_clear_i       (mz_jfe_drain_clear),
      .mz_dsp_drain_index_i       (mz_jfe_drain_index),
      .mz_dsp_held_o              (mz_dsp_held),
      .mz_dsp_held_tag_o          (mz_dsp_held_tag),
      .mz_dsp_closed_o            (mz_dsp_closed),
      .mz_dsp_drain_valid_o       (mz_dsp_drain_valid),
      .mz_dsp_drain_tag_o         (mz_dsp_drain_tag),
      .mz_dsp_drain_count_o       (mz_dsp_drain_count),
      .mz_dsp_idle_o              (mz_dsp_idle),
      .mz_dsp_cbq_valid_o         (mz_dsp_cbq_valid),
      .mz_dsp_cbq_ready_i         (mz_tbm_cbq_ready),
      .mz_dsp_cbq_job_o           (mz_dsp_cbq_job),
      .mz_dsp_cbq_cb_o            (mz_dsp_cbq_cb),
      .mz_dsp_cbp_valid_i         (mz_tbm_cbp_valid),
      .mz_dsp_cbp_ready_o         (mz_dsp_cbp_ready),
      .mz_dsp_cbp_prm_i           (mz_tbm_cbp_prm),
      .mz_dsp_drop_valid_o        (mz_dsp_drop_valid),
      .mz_dsp_drop_job_o          (mz_dsp_drop_job),
      .mz_dsp_drop_cb_o           (mz_dsp_drop_cb),
      .mz_dsp_rx_valid_o          (mz_dsp_rx_valid),
      .mz_dsp_rx_ready_i          (mz_rrc_rx_ready),
      .mz_dsp_rx_data_o           (mz_dsp_rx_data),
      .mz_dsp_rx_last_o           (mz_dsp_rx_last),
      .mz_dsp_rx_prm_o            (mz_dsp_rx_prm),
      .mz_dsp_rx_buf_o            (mz_dsp_rx_buf),
      .mz_dsp_rx_drop_o           (unused_dsp_rx_drop),
      .mz_dsp_ib_wr_en_i          (mz_rrc_ib_wr_en),
      .mz_dsp_ib_wr_buf_i         (mz_rrc_ib_wr_buf),
      .mz_dsp_ib_wr_addr_i        (mz_rrc_ib_wr_addr),
      .mz_dsp_ib_wr_data_i        (mz_rrc_ib_wr_data),
      .mz_dsp_cb_done_valid_i     (mz_rrc_cb_done_valid),
      .mz_dsp_cb_done_buf_i       (mz_rrc_cb_done_buf),
      .mz_dsp_eng_cmd_valid_o     (mz_dsp_eng_cmd_valid),
      .mz_dsp_eng_cmd_ready_i     (mz_eng_cmd_ready),
      .mz_dsp_eng_cmd_bg_o        (mz_dsp_eng_cmd_bg),
      .mz_dsp_eng_cmd_zc_o        (mz_dsp_eng_cmd_zc),
      .mz_dsp_eng_cmd_kp_o        (mz_dsp_eng_cmd_kp),
      .mz_dsp_eng_cmd_crc_sel_o   (mz_dsp_eng_cmd_crc_sel),
      .mz_dsp_eng_cmd_max_iter_o  (mz_dsp_eng_cmd_max_iter),
      .mz_dsp_eng_cmd_term_en_o   (mz_dsp_eng_cmd_term_en),
      .mz_dsp_eng_cmd_ed_en_o     (mz_dsp_eng_cmd_ed_en),
      .mz_dsp_eng_cmd_ed_limit_o  (mz_dsp_eng_cmd_ed_limit),
      .mz_dsp_eng_cmd_t0_o        (mz_dsp_eng_cmd_t0),
      .mz_dsp_eng_cmd_td_o        (mz_dsp_eng_cmd_td),
      .mz_dsp_eng_cmd_offset_o    (mz_dsp_eng_cmd_offset),
      .mz_dsp_eng_cmd_cover_cols_o(mz_dsp_eng_cmd_cover_cols),
      .mz_dsp_eng_cmd_soft_en_o   (mz_dsp_eng_cmd_soft_en),
      .mz_dsp_eng_cmd_ncb_o       (mz_dsp_eng_cmd_ncb),
      .mz_dsp_eng_abort_o         (mz_dsp_eng_abort),
      .mz_dsp_eng_ib_rd_en_i      (mz_eng_ib_rd_en),
      .mz_dsp_eng_ib_rd_addr_i    (mz_eng_ib_rd_addr),
      .mz_dsp_eng_ib_rd_data_o    (mz_dsp_eng_ib_rd_data),
      .mz_dsp_eng_res_valid_i     (mz_eng_res_valid),
      .mz_dsp_eng_res_ready_i     (mz_opk_res_ready),
      .mz_dsp_eng_job_o           (mz_dsp_eng_job),
      .mz_dsp_eng_cb_o            (mz_dsp_eng_cb),
      .mz_dsp_eng_prm_o           (mz_dsp_eng_prm)
  );

  // TRANSPORT-BLOCK MANAGER
  mz_tbm #(
      .NUM_ENGINES   (NUM_ENGINES),
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE),
      .CBP_W         (CBP_W)
  ) u_tbm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_tbm_job_valid_i   (mz_jfe_job_valid),
      .mz_tbm_job_id_i      (mz_jfe_job_id),
      .mz_tbm_job_err_i     (mz_jfe_job_err),
      .mz_tbm_job_desc_i    (mz_jfe_job_desc),
      .mz_tbm_job_sched_i   (mz_jfe_job_sched),
      .mz_tbm_abort_i       (mz_jfe_abort),
      .mz_tbm_closed_i      (mz_dsp_closed),
      .mz_tbm_ctx_valid_i   (mz_jfe_ctx_valid),
      .mz_tbm_ctx_job_i     (mz_jfe_ctx_job),
      .mz_tbm_ctx_err_i     (mz_jfe_ctx_err),
      .mz_tbm_ctx_rec_i     (mz_jfe_ctx_rec),
      .mz_tbm_cbq_valid_i   (mz_dsp_cbq_valid),
      .mz_tbm_cbq_ready_o   (mz_tbm_cbq_ready),
      .mz_tbm_cbq_job_i     (mz_dsp_cbq_job),
      .mz_tbm_cbq_cb_i      (mz_dsp_cbq_cb),
      .mz_tbm_cbp_valid_o   (mz_tbm_cbp_valid),
      .mz_tbm_cbp_ready_i   (mz_dsp_cbp_ready),
      .mz_tbm_cbp_prm_o     (mz_tbm_cbp_prm),
      .mz_tbm_wb_valid_i    (mz_hcb_wb_valid),
      .mz_tbm_wb_job_i      (mz_hcb_wb_job),
      .mz_tbm_wb_cb_i       (mz_hcb_wb_cb),
      .mz_tbm_wb_rd_err_i   (mz_hcb_wb_rd_err),
      .mz_tbm_wb_wr_err_i   (mz_hcb_wb_wr_err),
      .mz_tbm_drop_valid_i  (mz_dsp_drop_valid),
      .mz_tbm_drop_job_i    (mz_dsp_drop_job),
      .mz_tbm_drop_cb_i     (mz_dsp_drop_cb),
      .mz_tbm_cbw_valid_i   (mz_opk_cbw_valid),
      .mz_tbm_cbw_ready_o   (mz_tbm_cbw_ready),
      .mz_tbm_cbw_job_i     (mz_opk_cbw_job),
      .mz_tbm_cbw_cb_i      (mz_opk_cbw_cb),
      .mz_tbm_cbw_pass_i    (mz_opk_cbw_pass),
      .mz_tbm_cbw_iter_i    (mz_opk_cbw_iter),
      .mz_tbm_cbw_fallback_i(mz_opk_cbw_fallback),
      .mz_tbm_cbw_aborted_i (mz_opk_cbw_aborted),
      .mz_tbm_cbw_tbcrc_i   (mz_opk_cbw_tbcrc),
      .mz_tbm_werr_valid_i  (mz_opk_werr_valid),
      .mz_tbm_werr_job_i    (mz_opk_werr_job),
      .mz_tbm_done_valid_o  (mz_tbm_done_valid),
      .mz_tbm_done_ready_i  (mz_jfe_done_ready),
      .mz_tbm_done_job_o    (mz_tbm_done_job),
      .mz_tbm_done_rec_o    (mz_tbm_done_rec),
      .mz_tbm_done_ctx_o    (mz_tbm_done_ctx),
      .mz_tbm_idle_o        (mz_tbm_idle)
  );

  // RATE RECOVERY
  mz_rrc #(
      .LANES (LANES),
      .LLR_W (LLR_W),
      .HARQ_W(HARQ_W),
      .CBP_W (CBP_W)
  ) u_rrc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_rrc_rx_valid_i       (mz_dsp_rx_valid),
      .mz_rrc_rx_ready_o       (mz_rrc_rx_ready),
      .mz_rrc_rx_data_i        (mz_dsp_rx_data),
      .mz_rrc_rx_last_i        (mz_dsp_rx_last),
      .mz_rrc_rx_prm_i         (mz_dsp_rx_prm),
      .mz_rrc_rx_buf_i         (mz_dsp_rx_buf),
      .mz_rrc_ib_wr_en_o       (mz_rrc_ib_wr_en),
      .mz_rrc_ib_wr_buf_o      (mz_rrc_ib_wr_buf),
      .mz_rrc_ib_wr_addr_o     (mz_rrc_ib_wr_addr),
      .mz_rrc_ib_wr_data_o     (mz_rrc_ib_wr_data),
      .mz_rrc_cb_done_valid_o  (mz_rrc_cb_done_valid),
      .mz_rrc_cb_done_buf_o    (mz_rrc_cb_done_buf),
      .mz_rrc_pf_valid_o       (mz_rrc_pf_valid),
      .mz_rrc_pf_ready_i       (mz_hcb_pf_ready),
      .mz_rrc_pf_prm_o         (mz_rrc_pf_prm),
      .mz_rrc_walk_valid_o     (mz_rrc_walk_valid),
      .mz_rrc_walk_ready_i     (mz_hcb_walk_ready),
      .mz_rrc_walk_prm_o       (mz_rrc_walk_prm),
      .mz_rrc_chk_valid_o      (mz_rrc_chk_valid),
      .mz_rrc_chk_ready_i      (mz_hcb_chk_ready),
      .mz_rrc_chk_new_o        (mz_rrc_chk_new),
      .mz_rrc_chk_cov_o        (mz_rrc_chk_cov),
      .mz_rrc_chk_fill_o       (mz_rrc_chk_fill),
      .mz_rrc_chk_zero_o       (mz_rrc_chk_zero),
      .mz_rrc_chk_index_o      (mz_rrc_chk_index),
      .mz_rrc_chk_first_o      (mz_rrc_chk_first),
      .mz_rrc_chk_last_o       (mz_rrc_chk_last),
      .mz_rrc_chk_stride_o     (mz_rrc_chk_stride),
      .mz_rrc_chk_stride_last_o(mz_rrc_chk_stride_last),
      .mz_rrc_chk_read_o       (mz_rrc_chk_read),
      .mz_rrc_chk_harq_o       (mz_rrc_chk_harq),
      .mz_rrc_chk_meta_o       (mz_rrc_chk_meta),
      .mz_rrc_dec_valid_i      (mz_hcb_dec_valid),
      .mz_rrc_dec_ready_o      (mz_rrc_dec_ready),
      .mz_rrc_dec_data_i       (mz_hcb_dec_data),
      .mz_rrc_dec_first_i      (mz_hcb_dec_first),
      .mz_rrc_dec_last_i       (mz_hcb_dec_last),
      .mz_rrc_dec_final_i      (mz_hcb_dec_final),
      .mz_rrc_dec_meta_i       (mz_hcb_dec_meta),
      .mz_rrc_verdict_valid_i  (mz_hcb_verdict_valid),
      .mz_rrc_verdict_redo_i   (mz_hcb_verdict_redo),
      .mz_rrc_idle_o           (mz_rrc_idle)
  );

  // HARQ COMBINER
  mz_hcb #(
      .HARQ_W(HARQ_W),
      .CBP_W (CBP_W)
  ) u_hcb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_hcb_pf_valid_i       (mz_rrc_pf_valid),
      .mz_hcb_pf_ready_o       (mz_hcb_pf_ready),
      .mz_hcb_pf_prm_i         (mz_rrc_pf_prm),
      .mz_hcb_walk_valid_i     (mz_rrc_walk_valid),
      .mz_hcb_walk_ready_o     (mz_hcb_walk_ready),
      .mz_hcb_walk_prm_i       (mz_rrc_walk_prm),
      .mz_hcb_chk_valid_i      (mz_rrc_chk_valid),
      .mz_hcb_chk_ready_o      (mz_hcb_chk_ready),
      .mz_hcb_chk_new_i        (mz_rrc_chk_new),
      .mz_hcb_chk_cov_i        (mz_rrc_chk_cov),
      .mz_hcb_chk_fill_i       (mz_rrc_chk_fill),
      .mz_hcb_chk_zero_i       (mz_rrc_chk_zero),
      .mz_hcb_chk_index_i      (mz_rrc_chk_index),
      .mz_hcb_chk_first_i      (mz_rrc_chk_first),
      .mz_hcb_chk_last_i       (mz_rrc_chk_last),
      .mz_hcb_chk_stride_i     (mz_rrc_chk_stride),
      .mz_hcb_chk_stride_last_i(mz_rrc_chk_stride_last),
      .mz_hcb_chk_read_i       (mz_rrc_chk_read),
      .mz_hcb_chk_harq_i       (mz_rrc_chk_harq),
      .mz_hcb_chk_meta_i       (mz_rrc_chk_meta),
      .mz_hcb_dec_valid_o      (mz_hcb_dec_valid),
      .mz_hcb_dec_ready_i      (mz_rrc_dec_ready),
      .mz_hcb_dec_data_o       (mz_hcb_dec_data),
      .mz_hcb_dec_first_o      (mz_hcb_dec_first),
      .mz_hcb_dec_last_o       (mz_hcb_dec_last),
      .mz_hcb_dec_final_o      (mz_hcb_dec_final),
      .mz_hcb_dec_meta_o       (mz_hcb_dec_meta),
      .mz_hcb_verdict_valid_o  (mz_hcb_verdict_valid),
      .mz_hcb_verdict_redo_o   (mz_hcb_verdict_redo),
      .mz_hcb_rdreq_valid_o    (mz_hcb_rdreq_valid),
      .mz_hcb_rdreq_ready_i    (mz_dma_rdreq_ready[1]),
      .mz_hcb_rdreq_addr_o     (mz_hcb_rdreq_addr),
      .mz_hcb_rdreq_beats_o    (mz_hcb_rdreq_beats),
      .mz_hcb_rdreq_first_o    (mz_hcb_rdreq_first),
      .mz_hcb_rdreq_area_o     (mz_hcb_rdreq_area),
      .mz_hcb_rd_valid_i       (mz_dma_rd_valid[1]),
      .mz_hcb_rd_ready_o       (mz_hcb_rd_ready),
      .mz_hcb_rd_data_i        (mz_dma_rd_data),
      .mz_hcb_rd_err_i         (mz_dma_rd_err),
      .mz_hcb_rd_last_i        (mz_dma_rd_last),
      .mz_hcb_wrreq_valid_o    (mz_hcb_wrreq_valid),
      .mz_hcb_wrreq_ready_i    (mz_dma_wrreq_ready[0]),
      .mz_hcb_wrreq_addr_o     (mz_hcb_wrreq_addr),
      .mz_hcb_wrreq_beats_o    (mz_hcb_wrreq_beats),
      .mz_hcb_wrreq_id_o       (mz_hcb_wrreq_id),
      .mz_hcb_wrreq_tag_o      (mz_hcb_wrreq_tag),
      .mz_hcb_wrreq_last_o     (mz_hcb_wrreq_last),
      .mz_hcb_wr_valid_o       (mz_hcb_wr_valid),
      .mz_hcb_wr_ready_i       (mz_dma_wr_ready[0]),
      .mz_hcb_wr_data_o        (mz_hcb_wr_data),
      .mz_hcb_wr_strb_o        (mz_hcb_wr_strb),
      .mz_hcb_wrrsp_valid_i    (mz_dma_wrrsp_valid[0]),
      .mz_hcb_wrrsp_tag_i      (mz_dma_wrrsp_tag),
      .mz_hcb_wrrsp_err_i      (mz_dma_wrrsp_err),
      .mz_hcb_hz_valid_o       (mz_hcb_hz_valid),
      .mz_hcb_hz_ready_i       (mz_dma_hz_ready),
      .mz_hcb_hz_addr_o        (mz_hcb_hz_addr),
      .mz_hcb_hz_bytes_o       (mz_hcb_hz_bytes),
      .mz_hcb_hz_tag_o         (mz_hcb_hz_tag),
      .mz_hcb_wb_valid_o       (mz_hcb_wb_valid),
      .mz_hcb_wb_job_o         (mz_hcb_wb_job),
      .mz_hcb_wb_cb_o          (mz_hcb_wb_cb),
      .mz_hcb_wb_rd_err_o      (mz_hcb_wb_rd_err),
      .mz_hcb_wb_wr_err_o      (mz_hcb_wb_wr_err),
      .mz_hcb_idle_o           (mz_hcb_idle)
  );

  // DECODER ENGINES
  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_engine
      mz_dec_engine #(
          .LANES (LANES),
          .HARQ_W(HARQ_W),
          .LLR_W (LLR_W)
      ) u_engine (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .mz_eng_cmd_valid_i      (mz_dsp_eng_cmd_valid[engine]),
          .mz_eng_cmd_ready_o      (mz_eng_cmd_ready[engine]),
          .mz_eng_cmd_bg_i         (mz_dsp_eng_cmd_bg[engine]),
          .mz_eng_cmd_zc_i         (mz_dsp_eng_cmd_zc[engine*9+:9]),
          .mz_eng_cmd_kp_i         (mz_dsp_eng_cmd_kp[engine*16+:16]),
          .mz_eng_cmd_crc_sel_i    (mz_dsp_eng_cmd_crc_sel[engine*2+:2]),
          .mz_eng_cmd_max_iter_i   (mz_dsp_eng_cmd_max_iter[engine*8+:8]),
          .mz_eng_cmd_term_en_i    (mz_dsp_eng_cmd_term_en[engine]),
          .mz_eng_cmd_ed_en_i      (mz_dsp_eng_cmd_ed_en[engine]),
          .mz_eng_cmd_ed_limit_i   (mz_dsp_eng_cmd_ed_limit[engine*8+:8]),
          .mz_eng_cmd_t0_i         (mz_dsp_eng_cmd_t0[engine*10+:10]),
          .mz_eng_cmd_td_i         (mz_dsp_eng_cmd_td[engine*8+:8]),
          .mz_eng_cmd_offset_i     (mz_dsp_eng_cmd_offset[engine*3+:3]),
          .mz_eng_cmd_cover_cols_i (mz_dsp_eng_cmd_cover_cols[engine*7+:7]),
          .mz_eng_cmd_soft_en_i    (mz_dsp_eng_cmd_soft_en[engine]),
          .mz_eng_cmd_ncb_i        (mz_dsp_eng_cmd_ncb[engine*16+:16]),
          .mz_eng_abort_i          (mz_dsp_eng_abort[engine]),
          .mz_eng_ib_rd_en_o       (mz_eng_ib_rd_en[engine]),
          .mz_eng_ib_rd_addr_o     (mz_eng_ib_rd_addr[engine*9+:9]),
          .mz_eng_ib_rd_data_i     (mz_dsp_eng_ib_rd_data[engine*IB_W+:IB_W]),
          .mz_eng_hb_valid_o       (mz_eng_hb_valid[engine]),
          .mz_eng_hb_ready_i       (mz_opk_hb_ready[engine]),
          .mz_eng_hb_data_o        (mz_eng_hb_data[engine*128+:128]),
          .mz_eng_hb_nbits_o       (mz_eng_hb_nbits[engine*8+:8]),
          .mz_eng_hb_last_o        (mz_eng_hb_last[engine]),
          .mz_eng_so_valid_o       (mz_eng_so_valid[engine]),
          .mz_eng_so_ready_i       (mz_sor_so_ready[engine]),
          .mz_eng_so_data_o        (mz_eng_so_data[engine*512+:512]),
          .mz_eng_so_k_o           (mz_eng_so_k[engine*16+:16]),
          .mz_eng_so_count_o       (mz_eng_so_count[engine*7+:7]),
          .mz_eng_so_last_o        (mz_eng_so_last[engine]),
          .mz_eng_res_valid_o      (mz_eng_res_valid[engine]),
          .mz_eng_res_ready_i      (mz_opk_res_ready[engine]),
          .mz_eng_res_pass_o       (mz_eng_res_pass[engine]),
          .mz_eng_res_crc_ok_o     (mz_eng_res_crc_ok[engine]),
          .mz_eng_res_syn_zero_o   (mz_eng_res_syn_zero[engine]),
          .mz_eng_res_fallback_o   (mz_eng_res_fallback[engine]),
          .mz_eng_res_aborted_o    (mz_eng_res_aborted[engine]),
          .mz_eng_res_iter_o       (mz_eng_res_iter[engine*8+:8]),
          .mz_eng_res_ed_iter_o    (mz_eng_res_ed_iter[engine*8+:8]),
          .mz_eng_res_crc_o        (mz_eng_res_crc[engine*24+:24]),
          .mz_eng_res_app_writes_o (mz_eng_res_app_writes[engine*32+:32]),
          .mz_eng_res_decided_sum_o(mz_eng_res_decided_sum[engine*32+:32]),
          .mz_eng_iter_start_o     (unused_eng_iter_start[engine]),
          .mz_eng_iter_done_o      (unused_eng_iter_done[engine]),
          .mz_eng_busy_o           (mz_eng_busy[engine])
      );
    end
  endgenerate

  // OUTPUT PACKER
  mz_opk #(
      .NUM_ENGINES(NUM_ENGINES),
      .CBP_W      (CBP_W)
  ) u_opk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_opk_hb_valid_i       (mz_eng_hb_valid),
      .mz_opk_hb_ready_o       (mz_opk_hb_ready),
      .mz_opk_hb_data_i        (mz_eng_hb_data),
      .mz_opk_hb_nbits_i       (mz_eng_hb_nbits),
      .mz_opk_hb_last_i        (mz_eng_hb_last),
      .mz_opk_res_valid_i      (mz_eng_res_valid),
      .mz_opk_res_ready_o      (mz_opk_res_ready),
      .mz_opk_res_pass_i       (mz_eng_res_pass),
      .mz_opk_res_crc_ok_i     (mz_eng_res_crc_ok),
      .mz_opk_res_syn_zero_i   (mz_eng_res_syn_zero),
      .mz_opk_res_fallback_i   (mz_eng_res_fallback),
      .mz_opk_res_aborted_i    (mz_eng_res_aborted),
      .mz_opk_res_iter_i       (mz_eng_res_iter),
      .mz_opk_res_ed_iter_i    (mz_eng_res_ed_iter),
      .mz_opk_res_crc_i        (mz_eng_res_crc),
      .mz_opk_res_app_writes_i (mz_eng_res_app_writes),
      .mz_opk_res_decided_sum_i(mz_eng_res_decided_sum),
      .mz_opk_eng_job_i        (mz_dsp_eng_job),
      .mz_opk_eng_cb_i         (mz_dsp_eng_cb),
      .mz_opk_eng_prm_i        (mz_dsp_eng_prm),
      .mz_opk_sor_done_i       (mz_sor_done),
      .mz_opk_wb_valid_i       (mz_hcb_wb_valid),
      .mz_opk_wb_job_i         (mz_hcb_wb_job),
      .mz_opk_wb_cb_i          (mz_hcb_wb_cb),
      .mz_opk_wb_rd_err_i      (mz_hcb_wb_rd_err),
      .mz_opk_wb_wr_err_i      (mz_hcb_wb_wr_err),
      .mz_opk_drop_valid_i     (mz_dsp_drop_valid),
      .mz_opk_drop_job_i       (mz_dsp_drop_job),
      .mz_opk_drop_cb_i        (mz_dsp_drop_cb),
      .mz_opk_done_valid_i     (mz_tbm_done_valid),
      .mz_opk_done_ready_i     (mz_jfe_done_ready),
      .mz_opk_done_job_i       (mz_tbm_done_job),
      .mz_opk_cbw_valid_o      (mz_opk_cbw_valid),
      .mz_opk_cbw_ready_i      (mz_tbm_cbw_ready),
      .mz_opk_cbw_job_o        (mz_opk_cbw_job),
      .mz_opk_cbw_cb_o         (mz_opk_cbw_cb),
      .mz_opk_cbw_pass_o       (mz_opk_cbw_pass),
      .mz_opk_cbw_iter_o       (mz_opk_cbw_iter),
      .mz_opk_cbw_fallback_o   (mz_opk_cbw_fallback),
      .mz_opk_cbw_aborted_o    (mz_opk_cbw_aborted),
      .mz_opk_cbw_tbcrc_o      (mz_opk_cbw_tbcrc),
      .mz_opk_werr_valid_o     (mz_opk_werr_valid),
      .mz_opk_werr_job_o       (mz_opk_werr_job),
      .mz_opk_cpl_valid_i      (mz_jfe_cpl_valid),
      .mz_opk_cpl_ready_o      (mz_opk_cpl_ready),
      .mz_opk_cpl_addr_i       (mz_jfe_cpl_addr),
      .mz_opk_cpl_queue_i      (mz_jfe_cpl_queue),
      .mz_opk_cpl_job_i        (mz_jfe_cpl_job),
      .mz_opk_cpl_rec_i        (mz_jfe_cpl_rec),
      .mz_opk_cpl_ctx_i        (mz_jfe_cpl_ctx),
      .mz_opk_cpl_done_valid_o (mz_opk_cpl_done_valid),
      .mz_opk_cpl_done_queue_o (mz_opk_cpl_done_queue),
      .mz_opk_cpl_done_err_o   (mz_opk_cpl_done_err),
      .mz_opk_wrreq_valid_o    (mz_opk_wrreq_valid),
      .mz_opk_wrreq_ready_i    (mz_dma_wrreq_ready[1]),
      .mz_opk_wrreq_addr_o     (mz_opk_wrreq_addr),
      .mz_opk_wrreq_beats_o    (mz_opk_wrreq_beats),
      .mz_opk_wrreq_id_o       (mz_opk_wrreq_id),
      .mz_opk_wrreq_tag_o      (mz_opk_wrreq_tag),
      .mz_opk_wr_valid_o       (mz_opk_wr_valid),
      .mz_opk_wr_ready_i       (mz_dma_wr_ready[1]),
      .mz_opk_wr_data_o        (mz_opk_wr_data),
      .mz_opk_wr_strb_o        (mz_opk_wr_strb),
      .mz_opk_wr_last_o        (unused_opk_wr_last),
      .mz_opk_wrrsp_valid_i    (mz_dma_wrrsp_valid[1]),
      .mz_opk_wrrsp_tag_i      (mz_dma_wrrsp_tag),
      .mz_opk_wrrsp_err_i      (mz_dma_wrrsp_err),
      .mz_opk_enc_wrrsp_valid_i(mz_dma_wrrsp_valid[2]),
      .mz_opk_sor_wrrsp_valid_i(mz_dma_wrrsp_valid[3]),
      .mz_opk_idle_o           (mz_opk_idle)
  );

  // ENCODER
  mz_enc #(
      .LANES(LANES)
  ) u_enc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_jfe_job_valid_i    (mz_jfe_job_valid),
      .mz_jfe_job_id_i       (mz_jfe_job_id),
      .mz_jfe_job_err_i      (mz_jfe_job_err),
      .mz_jfe_job_desc_i     (mz_jfe_job_desc),
      .mz_jfe_abort_i        (mz_jfe_abort),
      .mz_enc_rdreq_valid_o  (mz_enc_rdreq_valid),
      .mz_dma_rdreq_ready_i  (mz_dma_rdreq_ready[2]),
      .mz_enc_rdreq_addr_o   (mz_enc_rdreq_addr),
      .mz_enc_rdreq_beats_o  (mz_enc_rdreq_beats),
      .mz_enc_rdreq_first_o  (mz_enc_rdreq_first),
      .mz_dma_rd_valid_i     (mz_dma_rd_valid[2]),
      .mz_enc_rd_ready_o     (mz_enc_rd_ready),
      .mz_dma_rd_data_i      (mz_dma_rd_data),
      .mz_dma_rd_err_i       (mz_dma_rd_err),
      .mz_dma_rd_last_i      (mz_dma_rd_last),
      .mz_enc_cw_wr_en_o     (mz_enc_cw_wr_en),
      .mz_enc_cw_wr_buf_o    (mz_enc_cw_wr_buf),
      .mz_enc_cw_wr_col_o    (mz_enc_cw_wr_col),
      .mz_enc_cw_wr_data_o   (mz_enc_cw_wr_data),
      .mz_rmt_cw_free_i      (mz_rmt_cw_free),
      .mz_enc_cb_valid_o     (mz_enc_cb_valid),
      .mz_rmt_cb_ready_i     (mz_rmt_cb_ready),
      .mz_enc_cb_buf_o       (mz_enc_cb_buf),
      .mz_enc_cb_job_o       (mz_enc_cb_job),
      .mz_enc_cb_cb_o        (mz_enc_cb_cb),
      .mz_enc_cb_first_o     (mz_enc_cb_first),
      .mz_enc_cb_last_o      (mz_enc_cb_last),
      .mz_enc_cb_bg_o        (mz_enc_cb_bg),
      .mz_enc_cb_zc_o        (mz_enc_cb_zc),
      .mz_enc_cb_kp_o        (mz_enc_cb_kp),
      .mz_enc_cb_k_o         (mz_enc_cb_k),
      .mz_enc_cb_ncb_o       (mz_enc_cb_ncb),
      .mz_enc_cb_e_o         (mz_enc_cb_e),
      .mz_enc_cb_qm_o        (mz_enc_cb_qm),
      .mz_enc_cb_rv_o        (mz_enc_cb_rv),
      .mz_enc_cb_out_addr_o  (mz_enc_cb_out_addr),
      .mz_enc_cb_bit_offset_o(mz_enc_cb_bit_offset),
      .mz_enc_cb_skip_o      (mz_enc_cb_skip),
      .mz_enc_cb_end_o       (mz_enc_cb_end),
      .mz_enc_cb_num_cb_o    (mz_enc_cb_num_cb),
      .mz_enc_cb_tb_crc_o    (mz_enc_cb_tb_crc),
      .mz_enc_cb_in_rd_err_o (mz_enc_cb_in_rd_err),
      .mz_enc_idle_o         (mz_enc_idle)
  );

  // RATE MATCHER
  mz_rmt u_rmt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_enc_cw_wr_en_i     (mz_enc_cw_wr_en),
      .mz_enc_cw_wr_buf_i    (mz_enc_cw_wr_buf),
      .mz_enc_cw_wr_col_i    (mz_enc_cw_wr_col),
      .mz_enc_cw_wr_data_i   (mz_enc_cw_wr_data),
      .mz_rmt_cw_free_o      (mz_rmt_cw_free),
      .mz_enc_cb_valid_i     (mz_enc_cb_valid),
      .mz_rmt_cb_ready_o     (mz_rmt_cb_ready),
      .mz_enc_cb_buf_i       (mz_enc_cb_buf),
      .mz_enc_cb_job_i       (mz_enc_cb_job),
      .mz_enc_cb_cb_i        (mz_enc_cb_cb),
      .mz_enc_cb_first_i     (mz_enc_cb_first),
      .mz_enc_cb_last_i      (mz_enc_cb_last),
      .mz_enc_cb_bg_i        (mz_enc_cb_bg),
      .mz_enc_cb_zc_i        (mz_enc_cb_zc),
      .mz_enc_cb_kp_i        (mz_enc_cb_kp),
      .mz_enc_cb_k_i         (mz_enc_cb_k),
      .mz_enc_cb_ncb_i       (mz_enc_cb_ncb),
      .mz_enc_cb_e_i         (mz_enc_cb_e),
      .mz_enc_cb_qm_i        (mz_enc_cb_qm),
      .mz_enc_cb_rv_i        (mz_enc_cb_rv),
      .mz_enc_cb_out_addr_i  (mz_enc_cb_out_addr),
      .mz_enc_cb_bit_offset_i(mz_enc_cb_bit_offset),
      .mz_enc_cb_skip_i      (mz_enc_cb_skip),
      .mz_enc_cb_end_i       (mz_enc_cb_end),
      .mz_enc_cb_num_cb_i    (mz_enc_cb_num_cb),
      .mz_enc_cb_tb_crc_i    (mz_enc_cb_tb_crc),
      .mz_enc_cb_in_rd_err_i (mz_enc_cb_in_rd_err),
      .mz_rmt_wrreq_valid_o  (mz_rmt_wrreq_valid),
      .mz_rmt_wrreq_ready_i  (mz_dma_wrreq_ready[2]),
      .mz_rmt_wrreq_addr_o   (mz_rmt_wrreq_addr),
      .mz_rmt_wrreq_beats_o  (mz_rmt_wrreq_beats),
      .mz_rmt_wrreq_id_o     (mz_rmt_wrreq_id),
      .mz_rmt_wrreq_tag_o    (mz_rmt_wrreq_tag),
      .mz_rmt_wrreq_issued_i (mz_dma_wrreq_issued[2]),
      .mz_rmt_wr_valid_o     (mz_rmt_wr_valid),
      .mz_rmt_wr_ready_i     (mz_dma_wr_ready[2]),
      .mz_rmt_wr_data_o      (mz_rmt_wr_data),
      .mz_rmt_wr_strb_o      (mz_rmt_wr_strb),
      .mz_rmt_done_valid_o   (mz_rmt_done_valid),
      .mz_rmt_done_ready_i   (mz_jfe_enc_done_ready),
      .mz_rmt_done_job_o     (mz_rmt_done_job),
      .mz_rmt_done_rec_o     (mz_rmt_done_rec),
      .mz_rmt_idle_o         (mz_rmt_idle)
  );

  // SOFT-OUTPUT RATE MATCHER
  mz_sor #(
      .NUM_ENGINES(NUM_ENGINES),
      .CBP_W      (CBP_W)
  ) u_sor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_sor_so_valid_i    (mz_eng_so_valid),
      .mz_sor_so_ready_o    (mz_sor_so_ready),
      .mz_sor_so_data_i     (mz_eng_so_data),
      .mz_sor_so_k_i        (mz_eng_so_k),
      .mz_sor_so_count_i    (mz_eng_so_count),
      .mz_sor_so_last_i     (mz_eng_so_last),
      .mz_sor_eng_prm_i     (mz_dsp_eng_prm),
      .mz_sor_done_o        (mz_sor_done),
      .mz_sor_urgent_o      (mz_sor_urgent),
      .mz_sor_wrreq_valid_o (mz_sor_wrreq_valid),
      .mz_sor_wrreq_ready_i (mz_dma_wrreq_ready[3]),
      .mz_sor_wrreq_addr_o  (mz_sor_wrreq_addr),
      .mz_sor_wrreq_beats_o (mz_sor_wrreq_beats),
      .mz_sor_wrreq_id_o    (mz_sor_wrreq_id),
      .mz_sor_wrreq_tag_o   (mz_sor_wrreq_tag),
      .mz_sor_wr_valid_o    (mz_sor_wr_valid),
      .mz_sor_wr_ready_i    (mz_dma_wr_ready[3]),
      .mz_sor_wr_data_o     (mz_sor_wr_data),
      .mz_sor_wr_strb_o     (mz_sor_wr_strb),
      .mz_sor_wrreq_issued_i(mz_dma_wrreq_issued[3]),
      .mz_sor_idle_o        (mz_sor_idle)
  );

  // DMA
  mz_dma #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_dma_rdreq_valid_i ({mz_enc_rdreq_valid, mz_hcb_rdreq_valid, mz_jfe_rdreq_valid}),
      .mz_dma_rdreq_ready_o (mz_dma_rdreq_ready),
      .mz_dma_rdreq_addr_i  ({mz_enc_rdreq_addr, mz_hcb_rdreq_addr, mz_jfe_rdreq_addr}),
      .mz_dma_rdreq_beats_i ({mz_enc_rdreq_beats, mz_hcb_rdreq_beats, mz_jfe_rdreq_beats}),
      .mz_dma_rdreq_first_i ({mz_enc_rdreq_first, mz_hcb_rdreq_first, mz_jfe_rdreq_first}),
      .mz_dma_rdreq_area_i  (mz_hcb_rdreq_area),
      .mz_dma_rd_valid_o    (mz_dma_rd_valid),
      .mz_dma_rd_ready_i    ({mz_enc_rd_ready, mz_hcb_rd_ready, mz_jfe_rd_ready}),
      .mz_dma_rd_data_o     (mz_dma_rd_data),
      .mz_dma_rd_err_o      (mz_dma_rd_err),
      .mz_dma_rd_last_o     (mz_dma_rd_last),
      .mz_dma_wrreq_valid_i ({
        mz_sor_wrreq_valid, mz_rmt_wrreq_valid, mz_opk_wrreq_valid, mz_hcb_wrreq_valid
      }),
      .mz_dma_wrreq_ready_o (mz_dma_wrreq_ready),
      .mz_dma_wrreq_addr_i  ({
        mz_sor_wrreq_addr, mz_rmt_wrreq_addr, mz_opk_wrreq_addr, mz_hcb_wrreq_addr
      }),
      .mz_dma_wrreq_beats_i ({
        mz_sor_wrreq_beats, mz_rmt_wrreq_beats, mz_opk_wrreq_beats, mz_hcb_wrreq_beats
      }),
      .mz_dma_wrreq_id_i    ({mz_sor_wrreq_id, mz_rmt_wrreq_id, mz_opk_wrreq_id, mz_hcb_wrreq_id}),
      .mz_dma_wrreq_tag_i   ({
        mz_sor_wrreq_tag, mz_rmt_wrreq_tag, mz_opk_wrreq_tag, mz_hcb_wrreq_tag
      }),
      .mz_dma_wrreq_last_i  ({3'b000, mz_hcb_wrreq_last}),
      .mz_dma_wrreq_issued_o(mz_dma_wrreq_issued),
      .mz_dma_wr_valid_i    ({mz_sor_wr_valid, mz_rmt_wr_valid, mz_opk_wr_valid, mz_hcb_wr_valid}),
      .mz_dma_wr_ready_o    (mz_dma_wr_ready),
      .mz_dma_wr_data_i     ({mz_sor_wr_data, mz_rmt_wr_data, mz_opk_wr_data, mz_hcb_wr_data}),
      .mz_dma_wr_strb_i     ({mz_sor_wr_strb, mz_rmt_wr_strb, mz_opk_wr_strb, mz_hcb_wr_strb}),
      .mz_dma_wrrsp_valid_o (mz_dma_wrrsp_valid),
      .mz_dma_wrrsp_tag_o   (mz_dma_wrrsp_tag),
      .mz_dma_wrrsp_err_o   (mz_dma_wrrsp_err),
      .mz_dma_wr_urgent_i   (mz_sor_urgent),
      .mz_dma_hz_valid_i    (mz_hcb_hz_valid),
      .mz_dma_hz_ready_o    (mz_dma_hz_ready),
      .mz_dma_hz_addr_i     (mz_hcb_hz_addr),
      .mz_dma_hz_bytes_i    (mz_hcb_hz_bytes),
      .mz_dma_hz_tag_i      (mz_hcb_hz_tag),
      .mz_dma_rd_resp_err_o (mz_dma_rd_resp_err),
      .mz_dma_wr_resp_err_o (mz_dma_wr_resp_err),
      .mz_dma_idle_o        (mz_dma_idle),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast)
  );

  wire unused = |{unused_dsp_rx_drop, unused_opk_wr_last, unused_eng_iter_start,
                  unused_eng_iter_done, mz_dma_wrreq_issued[1:0]};

endmodule
