// LDPC encoder: encode-job intake and order, transport-block input, CRC attachment and code words.
module mz_enc #(
    parameter integer LANES = 384  // 96, 192 or 384
) (
    input wire clk,
    input wire rst_n,

    // JOB EVENTS
    input wire         mz_jfe_job_valid_i,
    input wire [  5:0] mz_jfe_job_id_i,
    input wire [  7:0] mz_jfe_job_err_i,
    input wire [511:0] mz_jfe_job_desc_i,
    input wire [  7:0] mz_jfe_abort_i,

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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         mz_dma_rd_last_i,      // requests are counted in beats
    /* verilator lint_on UNUSEDSIGNAL */

    // CODE-WORD BUFFERS
    // Column col of d, so bit z is d bit col Zc + z (code-word bit c at (col + 2) Zc + z).
    output wire         mz_enc_cw_wr_en_o,
    output wire         mz_enc_cw_wr_buf_o,
    output wire [  6:0] mz_enc_cw_wr_col_o,
    output wire [383:0] mz_enc_cw_wr_data_o,
    input  wire [  1:0] mz_rmt_cw_free_i,

    // CODE-BLOCK HEADERS
    output wire        mz_enc_cb_valid_o,
    input  wire        mz_rmt_cb_ready_i,
    output wire        mz_enc_cb_buf_o,
    output wire [ 5:0] mz_enc_cb_job_o,
    output wire [ 7:0] mz_enc_cb_cb_o,
    output wire        mz_enc_cb_first_o,
    output wire        mz_enc_cb_last_o,
    output wire        mz_enc_cb_bg_o,
    output wire [ 8:0] mz_enc_cb_zc_o,
    output wire [15:0] mz_enc_cb_kp_o,
    output wire [15:0] mz_enc_cb_k_o,
    output wire [15:0] mz_enc_cb_ncb_o,
    output wire [15:0] mz_enc_cb_e_o,
    output wire [ 3:0] mz_enc_cb_qm_o,
    output wire [ 1:0] mz_enc_cb_rv_o,
    output wire [63:0] mz_enc_cb_out_addr_o,
    output wire [31:0] mz_enc_cb_bit_offset_o,
    output wire        mz_enc_cb_skip_o,
    output wire        mz_enc_cb_end_o,
    output wire [ 7:0] mz_enc_cb_num_cb_o,
    output wire [23:0] mz_enc_cb_tb_crc_o,
    output wire        mz_enc_cb_in_rd_err_o,

    // STATUS
    output wire mz_enc_idle_o  // no encode job held and nothing in flight
);

  // JOBS
  wire        cmd_valid;
  wire        cmd_ready;
  wire        req_valid;
  wire        req_ready;
  wire        cmd_skip;
  wire [ 5:0] cmd_job;
  wire [ 7:0] cmd_cb;
  wire        cmd_first;
  wire        cmd_last;
  wire        cmd_slot;
  wire        cmd_nosched;
  wire        cmd_bg;
  wire [ 8:0] cmd_zc;
  wire [15:0] cmd_kp;
  wire [15:0] cmd_k;
  wire [15:0] cmd_ncb;
  wire [15:0] cmd_e;
  wire [ 3:0] cmd_qm;
  wire [ 1:0] cmd_rv;
  wire [63:0] cmd_out_addr;
  wire [31:0] cmd_bit_offset;
  wire [ 7:0] cmd_num_cb;
  wire        cmd_tb_crc24;
  wire        cmd_cb_crc;
  wire [ 5:0] cmd_start_byte;
  wire [10:0] cmd_bytes;
  wire [ 1:0] cmd_crc_start;
  wire [ 1:0] cmd_crc_bytes;
  wire [63:0] req_base;
  wire [17:0] req_offset;
  wire [ 4:0] req_beats;
  wire        load_pop;
  wire        head_dead;
  wire        head_skip;
  wire        load_hold;
  wire        jobs_idle;

  mz_enc_jobs u_jobs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_jfe_job_valid_i      (mz_jfe_job_valid_i),
      .mz_jfe_job_id_i         (mz_jfe_job_id_i),
      .mz_jfe_job_err_i        (mz_jfe_job_err_i),
      .mz_jfe_job_desc_i       (mz_jfe_job_desc_i),
      .mz_jfe_abort_i          (mz_jfe_abort_i),
      .mz_enc_cmd_valid_o      (cmd_valid),
      .mz_enc_cmd_ready_i      (cmd_ready),
      .mz_enc_req_valid_o      (req_valid),
      .mz_enc_req_ready_i      (req_ready),
      .mz_enc_cmd_skip_o       (cmd_skip),
      .mz_enc_cmd_job_o        (cmd_job),
      .mz_enc_cmd_cb_o         (cmd_cb),
      .mz_enc_cmd_first_o      (cmd_first),
      .mz_enc_cmd_last_o       (cmd_last),
      .mz_enc_cmd_slot_o       (cmd_slot),
      .mz_enc_cmd_nosched_o    (cmd_nosched),
      .mz_enc_cmd_bg_o         (cmd_bg),
      .mz_enc_cmd_zc_o         (cmd_zc),
      .mz_enc_cmd_kp_o         (cmd_kp),
      .mz_enc_cmd_k_o          (cmd_k),
      .mz_enc_cmd_ncb_o        (cmd_ncb),
      .mz_enc_cmd_e_o          (cmd_e),
      .mz_enc_cmd_qm_o         (cmd_qm),
      .mz_enc_cmd_rv_o         (cmd_rv),
      .mz_enc_cmd_out_addr_o   (cmd_out_addr),
      .mz_enc_cmd_bit_offset_o (cmd_bit_offset),
      .mz_enc_cmd_num_cb_o     (cmd_num_cb),
      .mz_enc_cmd_tb_crc24_o   (cmd_tb_crc24),
      .mz_enc_cmd_cb_crc_o     (cmd_cb_crc),
      .mz_enc_cmd_start_byte_o (cmd_start_byte),
      .mz_enc_cmd_bytes_o      (cmd_bytes),
      .mz_enc_cmd_crc_start_o  (cmd_crc_start),
      .mz_enc_cmd_crc_bytes_o  (cmd_crc_bytes),
      .mz_enc_req_base_o       (req_base),
      .mz_enc_req_offset_o     (req_offset),
      .mz_enc_req_beats_o      (req_beats),
      .mz_enc_load_pop_i       (load_pop),
      .mz_enc_head_dead_o      (head_dead),
      .mz_enc_head_skip_o      (head_skip),
      .mz_enc_hold_o           (load_hold),
      .mz_enc_jobs_idle_o      (jobs_idle)
  );

  // INPUT READS
  wire         beat_valid;
  wire         beat_ready;
  wire [511:0] beat_data;
  wire         beat_err;
  wire         rd_idle;

  mz_enc_rd u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mz_enc_req_valid_i  (req_valid),
      .mz_enc_req_ready_o  (req_ready),
      .mz_enc_req_base_i   (req_base),
      .mz_enc_req_offset_i (req_offset),
      .mz_enc_req_beats_i  (req_beats),
      .mz_enc_rdreq_valid_o(mz_enc_rdreq_valid_o),
      .mz_dma_rdreq_ready_i(mz_dma_rdreq_ready_i),
      .mz_enc_rdreq_addr_o (mz_enc_rdreq_addr_o),
      .mz_enc_rdreq_beats_o(mz_enc_rdreq_beats_o),
      .mz_dma_rd_valid_i   (mz_dma_rd_valid_i),
      .mz_enc_rd_ready_o   (mz_enc_rd_ready_o),
      .mz_dma_rd_data_i    (mz_dma_rd_data_i),
      .mz_dma_rd_err_i     (mz_dma_rd_err_i),
      .mz_enc_beat_valid_o (beat_valid),
      .mz_enc_beat_ready_i (beat_ready),
      .mz_enc_beat_data_o  (beat_data),
      .mz_enc_beat_err_o   (beat_err),
      .mz_enc_rd_idle_o    (rd_idle)
  );

  // Encoder input has no HARQ hazard to snapshot.
  assign mz_enc_rdreq_first_o = 1'b0;

  // LOADER
  wire             load_wr_valid;
  wire             load_wr_ready;
  wire             load_wr_bank;
  wire [      4:0] load_wr_col;
  wire [      1:0] load_wr_pass;
  wire [LANES-1:0] load_wr_data;
  wire             release_valid;
  wire             release_bank;
  wire             meta_valid;
  wire             meta_ready;
  wire             meta_skip;
  wire             meta_end;
  wire             meta_quiet;
  wire             meta_bank;
  wire [      5:0] meta_job;
  wire [      7:0] meta_cb;
  wire             meta_first;
  wire             meta_last;
  wire             meta_bg;
  wire [      8:0] meta_zc;
  wire [     15:0] meta_kp;
  wire [     15:0] meta_k;
  wire [     15:0] meta_ncb;
  wire [     15:0] meta_e;
  wire [      3:0] meta_qm;
  wire [      1:0] meta_rv;
  wire [     63:0] meta_out_addr;
  wire [     31:0] meta_bit_offset;
  wire [      7:0] meta_num_cb;
  wire [     23:0] meta_tb_crc;
  wire             meta_rd_err;
  wire             load_idle;
  wire             core_held;

  mz_enc_load #(
      .LANES(LANES)
  ) u_load (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_enc_cmd_valid_i      (cmd_valid),
      .mz_enc_cmd_ready_o      (cmd_ready),
      .mz_enc_cmd_skip_i       (cmd_skip),
      .mz_enc_cmd_job_i        (cmd_job),
      .mz_enc_cmd_cb_i         (cmd_cb),
      .mz_enc_cmd_first_i      (cmd_first),
      .mz_enc_cmd_last_i       (cmd_last),
      .mz_enc_cmd_slot_i       (cmd_slot),
      .mz_enc_cmd_nosched_i    (cmd_nosched),
      .mz_enc_cmd_bg_i         (cmd_bg),
      .mz_enc_cmd_zc_i         (cmd_zc),
      .mz_enc_cmd_kp_i         (cmd_kp),
      .mz_enc_cmd_k_i          (cmd_k),
      .mz_enc_cmd_ncb_i        (cmd_ncb),
      .mz_enc_cmd_e_i          (cmd_e),
      .mz_enc_cmd_qm_i         (cmd_qm),
      .mz_enc_cmd_rv_i         (cmd_rv),
      .mz_enc_cmd_out_addr_i   (cmd_out_addr),
      .mz_enc_cmd_bit_offset_i (cmd_bit_offset),
      .mz_enc_cmd_num_cb_i     (cmd_num_cb),
      .mz_enc_cmd_tb_crc24_i   (cmd_tb_crc24),
      .mz_enc_cmd_cb_crc_i     (cmd_cb_crc),
      .mz_enc_cmd_start_byte_i (cmd_start_byte),
      .mz_enc_cmd_bytes_i      (cmd_bytes),
      .mz_enc_cmd_crc_start_i  (cmd_crc_start),
      .mz_enc_cmd_crc_bytes_i  (cmd_crc_bytes),
      .mz_jfe_abort_i          (mz_jfe_abort_i),
      .mz_enc_head_dead_i      (head_dead),
      .mz_enc_head_skip_i      (head_skip),
      .mz_enc_hold_i           (load_hold),
      .mz_enc_load_pop_o       (load_pop),
      .mz_enc_core_held_i      (core_held),
      .mz_enc_beat_valid_i     (beat_valid),
      .mz_enc_beat_ready_o     (beat_ready),
      .mz_enc_beat_data_i      (beat_data),
      .mz_enc_beat_err_i       (beat_err),
      .mz_enc_load_wr_valid_o  (load_wr_valid),
      .mz_enc_load_wr_ready_i  (load_wr_ready),
      .mz_enc_load_wr_bank_o   (load_wr_bank),
      .mz_enc_load_wr_col_o    (load_wr_col),
      .mz_enc_load_wr_pass_o   (load_wr_pass),
      .mz_enc_load_wr_data_o   (load_wr_data),
      .mz_enc_release_valid_i  (release_valid),
      .mz_enc_release_bank_i   (release_bank),
      .mz_enc_meta_valid_o     (meta_valid),
      .mz_enc_meta_ready_i     (meta_ready),
      .mz_enc_meta_skip_o      (meta_skip),
      .mz_enc_meta_end_o       (meta_end),
      .mz_enc_meta_quiet_o     (meta_quiet),
      .mz_enc_meta_bank_o      (meta_bank),
      .mz_enc_meta_job_o       (meta_job),
      .mz_enc_meta_cb_o        (meta_cb),
      .mz_enc_meta_first_o     (meta_first),
      .mz_enc_meta_last_o      (meta_last),
      .mz_enc_meta_bg_o        (meta_bg),
      .mz_enc_meta_zc_o        (meta_zc),
      .mz_enc_meta_kp_o        (meta_kp),
      .mz_enc_meta_k_o         (meta_k),
      .mz_enc_meta_ncb_o       (meta_ncb),
      .mz_enc_meta_e_o         (meta_e),
      .mz_enc_meta_qm_o        (meta_qm),
      .mz_enc_meta_rv_o        (meta_rv),
      .mz_enc_meta_out_addr_o  (meta_out_addr),
      .mz_enc_meta_bit_offset_o(meta_bit_offset),
      .mz_enc_meta_num_cb_o    (meta_num_cb),
      .mz_enc_meta_tb_crc_o    (meta_tb_crc),
      .mz_enc_meta_rd_err_o    (meta_rd_err),
      .mz_enc_load_idle_o      (load_idle)
  );

  // CORE
  wire core_idle;

  mz_enc_core #(
      .LANES(LANES)
  ) u_core (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_enc_meta_valid_i     (meta_valid),
      .mz_enc_meta_ready_o     (meta_ready),
      .mz_enc_meta_skip_i      (meta_skip),
      .mz_enc_meta_end_i       (meta_end),
      .mz_enc_meta_quiet_i     (meta_quiet),
      .mz_enc_meta_bank_i      (meta_bank),
      .mz_enc_meta_job_i       (meta_job),
      .mz_enc_meta_cb_i        (meta_cb),
      .mz_enc_meta_first_i     (meta_first),
      .mz_enc_meta_last_i      (meta_last),
      .mz_enc_meta_bg_i        (meta_bg),
      .mz_enc_meta_zc_i        (meta_zc),
      .mz_enc_meta_kp_i        (meta_kp),
      .mz_enc_meta_k_i         (meta_k),
      .mz_enc_meta_ncb_i       (meta_ncb),
      .mz_enc_meta_e_i         (meta_e),
      .mz_enc_meta_qm_i        (meta_qm),
      .mz_enc_meta_rv_i        (meta_rv),
      .mz_enc_meta_out_addr_i  (meta_out_addr),
      .mz_enc_meta_bit_offset_i(meta_bit_offset),
      .mz_enc_meta_num_cb_i    (meta_num_cb),
      .mz_enc_meta_tb_crc_i    (meta_tb_crc),
      .mz_enc_meta_rd_err_i    (meta_rd_err),
      .mz_enc_release_valid_o  (release_valid),
      .mz_enc_release_bank_o   (release_bank),
      .mz_enc_load_wr_valid_i  (load_wr_valid),
      .mz_enc_load_wr_ready_o  (load_wr_ready),
      .mz_enc_load_wr_bank_i   (load_wr_bank),
      .mz_enc_load_wr_col_i    (load_wr_col),
      .mz_enc_load_wr_pass_i   (load_wr_pass),
      .mz_enc_load_wr_data_i   (load_wr_data),
      .mz_enc_cw_wr_en_o       (mz_enc_cw_wr_en_o),
      .mz_enc_cw_wr_buf_o      (mz_enc_cw_wr_buf_o),
      .mz_enc_cw_wr_col_o      (mz_enc_cw_wr_col_o),
      .mz_enc_cw_wr_data_o     (mz_enc_cw_wr_data_o),
      .mz_rmt_cw_free_i        (mz_rmt_cw_free_i),
      .mz_enc_cb_valid_o       (mz_enc_cb_valid_o),
      .mz_rmt_cb_ready_i       (mz_rmt_cb_ready_i),
      .mz_enc_cb_buf_o         (mz_enc_cb_buf_o),
      .mz_enc_cb_job_o         (mz_enc_cb_job_o),
      .mz_enc_cb_cb_o          (mz_enc_cb_cb_o),
      .mz_enc_cb_first_o       (mz_enc_cb_first_o),
      .mz_enc_cb_last_o        (mz_enc_cb_last_o),
      .mz_enc_cb_bg_o          (mz_enc_cb_bg_o),
      .mz_enc_cb_zc_o          (mz_enc_cb_zc_o),
      .mz_enc_cb_kp_o          (mz_enc_cb_kp_o),
      .mz_enc_cb_k_o           (mz_enc_cb_k_o),
      .mz_enc_cb_ncb_o         (mz_enc_cb_ncb_o),
      .mz_enc_cb_e_o           (mz_enc_cb_e_o),
      .mz_enc_cb_qm_o          (mz_enc_cb_qm_o),
      .mz_enc_cb_rv_o          (mz_enc_cb_rv_o),
      .mz_enc_cb_out_addr_o    (mz_enc_cb_out_addr_o),
      .mz_enc_cb_bit_offset_o  (mz_enc_cb_bit_offset_o),
      .mz_enc_cb_skip_o        (mz_enc_cb_skip_o),
      .mz_enc_cb_end_o         (mz_enc_cb_end_o),
      .mz_enc_cb_num_cb_o      (mz_enc_cb_num_cb_o),
      .mz_enc_cb_tb_crc_o      (mz_enc_cb_tb_crc_o),
      .mz_enc_cb_in_rd_err_o   (mz_enc_cb_in_rd_err_o),
      .mz_enc_core_held_o      (core_held),
      .mz_enc_core_idle_o      (core_idle)
  );

  assign mz_enc_idle_o = jobs_idle && rd_idle && load_idle && core_idle;

endmodule
