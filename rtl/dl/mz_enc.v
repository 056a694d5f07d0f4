// LDPC encoder: encode-job intake and order, transport-block input, CRC attachment and code words.
module mz_enc #(
    parameter integer LANES = 384  // 96, 192 or 384
) (
    input  wire         clk,
    input  wire         rst_n,

    // JOB EVENTS
    input  wire         mz_jfe_job_valid_i,
    input  wire [  5:0] mz_jfe_job_id_i,
    input  wire [  7:0] mz_jfe_job_err_i,
    input  wire [511:0] mz_jfe_job_desc_i,
    input  wire [  7:0] mz_jfe_abort_i,

    // DMA READ CLIENT 2
    output wire         mz_enc_rdreq_valid_o,
    input  wire         mz_dma_rdreq_ready_i,
    output wire [ 63:0] mz_enc_rdreq_addr_o,
    output wire [ 15:0] mz_enc_rdreq_beats_o,
    output wire         mz_enc_rdreq_first_o,
    input  wire         mz_dma_rd_valid_i,
    output wire         mz_enc_rd_ready_o,
    input  wire [511:0] mz_dma_rd_data_i,
    input  wire         mz_dma_rd_err_i,
    input  wire         mz_dma_rd_last_i,

    // CODE-WORD BUFFERS
    // Column col of d, so bit z is d bit col Zc + z (code-word bit c at (col + 2) Zc + z).
    output wire         mz_enc_cw_wr_en_o,
    output wire         mz_enc_cw_wr_buf_o,
    output wire [  6:0] mz_enc_cw_wr_col_o,
    output wire [383:0] mz_enc_cw_wr_data_o,
    input  wire [  1:0] mz_rmt_cw_free_i,

    // CODE-BLOCK HEADERS
    output wire         mz_enc_cb_valid_o,
    input  wire         mz_rmt_cb_ready_i,
    output wire         mz_enc_cb_buf_o,
    output wire [  5:0] mz_enc_cb_job_o,
    output wire [  7:0] mz_enc_cb_cb_o,
    output wire         mz_enc_cb_first_o,
    output wire         mz_enc_cb_last_o,
    output wire         mz_enc_cb_bg_o,
    output wire [  8:0] mz_enc_cb_zc_o,
    output wire [ 15:0] mz_enc_cb_kp_o,
    output wire [ 15:0] mz_enc_cb_k_o,
    output wire [ 15:0] mz_enc_cb_ncb_o,
    output wire [ 15:0] mz_enc_cb_e_o,
    output wire [  3:0] mz_enc_cb_qm_o,
    output wire [  1:0] mz_enc_cb_rv_o,
    output wire [ 63:0] mz_enc_cb_out_addr_o,
    output wire [ 31:0] mz_enc_cb_bit_offset_o,
    output wire         mz_enc_cb_skip_o,
    output wire [  7:0] mz_enc_cb_num_cb_o,
    output wire [ 23:0] mz_enc_cb_tb_crc_o,
    output wire         mz_enc_cb_in_rd_err_o,

    // STATUS
    output wire         mz_enc_idle_o  // no encode job held and nothing in flight
);

endmodule
