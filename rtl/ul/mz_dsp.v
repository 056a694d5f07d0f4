// Dispatcher: LLR ingress, input buffer pool and engine starts.
module mz_dsp #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter HARQ_W = 8,
    parameter JOBS_PER_QUEUE = 4,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // LLR INGRESS
    input  wire                                s_axis_llr_tvalid,
    output wire                                s_axis_llr_tready,
    input  wire [                       511:0] s_axis_llr_tdata,
    input  wire [                         7:0] s_axis_llr_tuser,
    input  wire                                s_axis_llr_tlast,
    // JOB FRONT END
    input  wire                                mz_dsp_job_valid_i,
    input  wire [                         5:0] mz_dsp_job_id_i,
    input  wire [                         7:0] mz_dsp_job_err_i,
    input  wire [                       511:0] mz_dsp_job_desc_i,
    input  wire [                         7:0] mz_dsp_job_sched_i,
    input  wire [                         7:0] mz_dsp_abort_i,
    input  wire                                mz_dsp_stop_i,
    input  wire                                mz_dsp_discard_i,
    input  wire                                mz_dsp_drain_clear_i,
    input  wire [                         2:0] mz_dsp_drain_index_i,
    output wire                                mz_dsp_held_o,
    output wire [                         7:0] mz_dsp_held_tag_o,
    output wire                                mz_dsp_closed_o,
    output wire [                         7:0] mz_dsp_drain_valid_o,
    output wire [                        63:0] mz_dsp_drain_tag_o,
    output wire [                       127:0] mz_dsp_drain_count_o,
    output wire                                mz_dsp_idle_o,
    // TRANSPORT-BLOCK MANAGER
    output wire                                mz_dsp_cbq_valid_o,
    input  wire                                mz_dsp_cbq_ready_i,
    output wire [                         5:0] mz_dsp_cbq_job_o,
    output wire [                         7:0] mz_dsp_cbq_cb_o,
    input  wire                                mz_dsp_cbp_valid_i,
    output wire                                mz_dsp_cbp_ready_o,
    input  wire [                   CBP_W-1:0] mz_dsp_cbp_prm_i,
    output wire                                mz_dsp_drop_valid_o,
    output wire [                         5:0] mz_dsp_drop_job_o,
    output wire [                         7:0] mz_dsp_drop_cb_o,
    // RATE RECOVERY
    output wire                                mz_dsp_rx_valid_o,
    input  wire                                mz_dsp_rx_ready_i,
    output wire [                       511:0] mz_dsp_rx_data_o,
    output wire                                mz_dsp_rx_last_o,
    output wire [                   CBP_W-1:0] mz_dsp_rx_prm_o,
    output wire [                         2:0] mz_dsp_rx_buf_o,
    output wire                                mz_dsp_rx_drop_o,
    input  wire                                mz_dsp_ib_wr_en_i,
    input  wire [                         2:0] mz_dsp_ib_wr_buf_i,
    input  wire [                         8:0] mz_dsp_ib_wr_addr_i,
    input  wire [            LANES*HARQ_W-1:0] mz_dsp_ib_wr_data_i,
    input  wire                                mz_dsp_cb_done_valid_i,
    input  wire [                         2:0] mz_dsp_cb_done_buf_i,
    // ENGINES, ONE FIELD PER ENGINE
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_valid_o,
    input  wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_ready_i,
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_bg_o,
    output wire [           NUM_ENGINES*9-1:0] mz_dsp_eng_cmd_zc_o,
    output wire [          NUM_ENGINES*16-1:0] mz_dsp_eng_cmd_kp_o,
    output wire [           NUM_ENGINES*2-1:0] mz_dsp_eng_cmd_crc_sel_o,
    output wire [           NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_max_iter_o,
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_term_en_o,
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_ed_en_o,
    output wire [           NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_ed_limit_o,
    output wire [          NUM_ENGINES*10-1:0] mz_dsp_eng_cmd_t0_o,
    output wire [           NUM_ENGINES*8-1:0] mz_dsp_eng_cmd_td_o,
    output wire [           NUM_ENGINES*3-1:0] mz_dsp_eng_cmd_offset_o,
    output wire [           NUM_ENGINES*7-1:0] mz_dsp_eng_cmd_cover_cols_o,
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_cmd_soft_en_o,
    output wire [          NUM_ENGINES*16-1:0] mz_dsp_eng_cmd_ncb_o,
    output wire [             NUM_ENGINES-1:0] mz_dsp_eng_abort_o,
    input  wire [             NUM_ENGINES-1:0] mz_dsp_eng_ib_rd_en_i,
    input  wire [           NUM_ENGINES*9-1:0] mz_dsp_eng_ib_rd_addr_i,
    output wire [NUM_ENGINES*LANES*HARQ_W-1:0] mz_dsp_eng_ib_rd_data_o,
    input  wire [             NUM_ENGINES-1:0] mz_dsp_eng_res_valid_i,
    input  wire [             NUM_ENGINES-1:0] mz_dsp_eng_res_ready_i,  // the output packer's ready
    // BLOCK ON EACH ENGINE, FOR THE OUTPUT PACKER
    output wire [           NUM_ENGINES*6-1:0] mz_dsp_eng_job_o,
    output wire [           NUM_ENGINES*8-1:0] mz_dsp_eng_cb_o,
    output wire [       NUM_ENGINES*CBP_W-1:0] mz_dsp_eng_prm_o
);

  `include "mz_defs.vh"

  // INGRESS
  wire             free_any;
  wire             free_low;
  wire [      2:0] free_buf;
  wire             claim;
  wire [      2:0] claim_buf;
  wire [      2:0] claim_queue;
  wire [CBP_W-1:0] claim_prm;
  wire             q0_wait;
  wire             ing_idle;

  mz_dsp_ing #(
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE),
      .CBP_W         (CBP_W)
  ) u_ing (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axis_llr_tvalid       (s_axis_llr_tvalid),
      .s_axis_llr_tready       (s_axis_llr_tready),
      .s_axis_llr_tdata        (s_axis_llr_tdata),
      .s_axis_llr_tuser        (s_axis_llr_tuser),
      .s_axis_llr_tlast        (s_axis_llr_tlast),
      .mz_dsp_ing_job_valid_i  (mz_dsp_job_valid_i),
      .mz_dsp_ing_job_id_i     (mz_dsp_job_id_i),
      .mz_dsp_ing_job_err_i    (mz_dsp_job_err_i),
      .mz_dsp_ing_job_op_i     (mz_dsp_job_desc_i[MZ_D_OP+:2]),
      .mz_dsp_ing_job_tag_i    (mz_dsp_job_desc_i[MZ_D_TAG+:8]),
      .mz_dsp_ing_job_sched_i  (mz_dsp_job_sched_i),
      .mz_dsp_ing_abort_i      (mz_dsp_abort_i),
      .mz_dsp_ing_stop_i       (mz_dsp_stop_i),
      .mz_dsp_ing_discard_i    (mz_dsp_discard_i),
      .mz_dsp_ing_drain_clear_i(mz_dsp_drain_clear_i),
      .mz_dsp_ing_drain_index_i(mz_dsp_drain_index_i),
      .mz_dsp_ing_held_o       (mz_dsp_held_o),
      .mz_dsp_ing_held_tag_o   (mz_dsp_held_tag_o),
      .mz_dsp_ing_closed_o     (mz_dsp_closed_o),
      .mz_dsp_ing_drain_valid_o(mz_dsp_drain_valid_o),
      .mz_dsp_ing_drain_tag_o  (mz_dsp_drain_tag_o),
      .mz_dsp_ing_drain_count_o(mz_dsp_drain_count_o),
      .mz_dsp_ing_idle_o       (ing_idle),
      .mz_dsp_ing_cbq_valid_o  (mz_dsp_cbq_valid_o),
      .mz_dsp_ing_cbq_ready_i  (mz_dsp_cbq_ready_i),
      .mz_dsp_ing_cbq_job_o    (mz_dsp_cbq_job_o),
      .mz_dsp_ing_cbq_cb_o     (mz_dsp_cbq_cb_o),
      .mz_dsp_ing_cbp_valid_i  (mz_dsp_cbp_valid_i),
      .mz_dsp_ing_cbp_ready_o  (mz_dsp_cbp_ready_o),
      .mz_dsp_ing_cbp_prm_i    (mz_dsp_cbp_prm_i),
      .mz_dsp_ing_free_any_i   (free_any),
      .mz_dsp_ing_free_low_i   (free_low),
      .mz_dsp_ing_free_buf_i   (free_buf),
      .mz_dsp_ing_claim_o      (claim),
      .mz_dsp_ing_claim_buf_o  (claim_buf),
      .mz_dsp_ing_claim_queue_o(claim_queue),
      .mz_dsp_ing_claim_prm_o  (claim_prm),
      .mz_dsp_ing_q0_wait_o    (q0_wait),
      .mz_dsp_ing_rx_valid_o   (mz_dsp_rx_valid_o),
      .mz_dsp_ing_rx_ready_i   (mz_dsp_rx_ready_i),
      .mz_dsp_ing_rx_data_o    (mz_dsp_rx_data_o),
      .mz_dsp_ing_rx_last_o    (mz_dsp_rx_last_o),
      .mz_dsp_ing_rx_prm_o     (mz_dsp_rx_prm_o),
      .mz_dsp_ing_rx_buf_o     (mz_dsp_rx_buf_o),
      .mz_dsp_ing_rx_drop_o    (mz_dsp_rx_drop_o)
  );

  // SCHEDULER
  wire [            NUM_ENGINES-1:0] res_fire = mz_dsp_eng_res_valid_i & mz_dsp_eng_res_ready_i;
  wire [      NUM_ENGINES*CBP_W-1:0] eng_prm;
  wire [          NUM_ENGINES*3-1:0] eng_buf;
  wire [          2*NUM_ENGINES-1:0] buf_run;
  wire [        2*NUM_ENGINES*2-1:0] buf_eng;
  wire                               sch_idle;

  mz_dsp_sch #(
      .NUM_ENGINES(NUM_ENGINES),
      .CBP_W      (CBP_W)
  ) u_sch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dsp_sch_claim_i     (claim),
      .mz_dsp_sch_claim_buf_i (claim_buf),
      .mz_dsp_sch_claim_queue_i(claim_queue),
      .mz_dsp_sch_claim_prm_i (claim_prm),
      .mz_dsp_sch_q0_wait_i   (q0_wait),
      .mz_dsp_sch_free_any_o  (free_any),
      .mz_dsp_sch_free_low_o  (free_low),
      .mz_dsp_sch_free_buf_o  (free_buf),
      .mz_dsp_sch_done_valid_i(mz_dsp_cb_done_valid_i),
      .mz_dsp_sch_done_buf_i  (mz_dsp_cb_done_buf_i),
      .mz_dsp_sch_abort_i     (mz_dsp_abort_i),
      .mz_dsp_sch_cmd_valid_o (mz_dsp_eng_cmd_valid_o),
      .mz_dsp_sch_cmd_ready_i (mz_dsp_eng_cmd_ready_i),
      .mz_dsp_sch_eng_prm_o   (eng_prm),
      .mz_dsp_sch_eng_abort_o (mz_dsp_eng_abort_o),
      .mz_dsp_sch_eng_buf_o   (eng_buf),
      .mz_dsp_sch_res_fire_i  (res_fire),
      .mz_dsp_sch_buf_run_o   (buf_run),
      .mz_dsp_sch_buf_eng_o   (buf_eng),
      .mz_dsp_sch_drop_valid_o(mz_dsp_drop_valid_o),
      .mz_dsp_sch_drop_job_o  (mz_dsp_drop_job_o),
      .mz_dsp_sch_drop_cb_o   (mz_dsp_drop_cb_o),
      .mz_dsp_sch_idle_o      (sch_idle)
  );

  // POOL
  mz_dsp_pool #(
      .NUM_ENGINES(NUM_ENGINES),
      .LANES      (LANES),
      .HARQ_W     (HARQ_W)
  ) u_pool (
      .clk                  (clk),
      .mz_dsp_pool_wr_en_i  (mz_dsp_ib_wr_en_i),
      .mz_dsp_pool_wr_buf_i (mz_dsp_ib_wr_buf_i),
      .mz_dsp_pool_wr_addr_i(mz_dsp_ib_wr_addr_i),
      .mz_dsp_pool_wr_data_i(mz_dsp_ib_wr_data_i),
      .mz_dsp_pool_buf_run_i(buf_run),
      .mz_dsp_pool_buf_eng_i(buf_eng),
      .mz_dsp_pool_eng_buf_i(eng_buf),
      .mz_dsp_pool_rd_en_i  (mz_dsp_eng_ib_rd_en_i),
      .mz_dsp_pool_rd_addr_i(mz_dsp_eng_ib_rd_addr_i),
      .mz_dsp_pool_rd_data_o(mz_dsp_eng_ib_rd_data_o)
  );

  // ENGINE COMMANDS
  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_cmd
      wire [CBP_W-1:0] prm = eng_prm[engine*CBP_W+:CBP_W];

      assign mz_dsp_eng_cmd_bg_o[engine]              = prm[MZ_P_BG];
      assign mz_dsp_eng_cmd_zc_o[engine*9+:9]         = prm[MZ_P_ZC+:9];
      assign mz_dsp_eng_cmd_kp_o[engine*16+:16]       = prm[MZ_P_KP+:16];
      assign mz_dsp_eng_cmd_crc_sel_o[engine*2+:2]    = prm[MZ_P_CRC_SEL+:2];
      assign mz_dsp_eng_cmd_max_iter_o[engine*8+:8]   = prm[MZ_P_MAX_ITER+:8];
      assign mz_dsp_eng_cmd_term_en_o[engine]         = prm[MZ_P_TERM_EN];
      assign mz_dsp_eng_cmd_ed_en_o[engine]           = prm[MZ_P_ED_EN];
      assign mz_dsp_eng_cmd_ed_limit_o[engine*8+:8]   = prm[MZ_P_ED_LIMIT+:8];
      assign mz_dsp_eng_cmd_t0_o[engine*10+:10]       = prm[MZ_P_T0+:10];
      assign mz_dsp_eng_cmd_td_o[engine*8+:8]         = prm[MZ_P_TD+:8];
      assign mz_dsp_eng_cmd_offset_o[engine*3+:3]     = prm[MZ_P_OFFSET+:3];
      assign mz_dsp_eng_cmd_cover_cols_o[engine*7+:7] = prm[MZ_P_COVER_COLS+:7];
      assign mz_dsp_eng_cmd_soft_en_o[engine]         = prm[MZ_P_SOFT_EN];
      assign mz_dsp_eng_cmd_ncb_o[engine*16+:16]      = prm[MZ_P_NCB+:16];
      assign mz_dsp_eng_job_o[engine*6+:6]            = prm[MZ_P_JOB+:6];
      assign mz_dsp_eng_cb_o[engine*8+:8]             = prm[MZ_P_CB+:8];
    end
  endgenerate

  assign mz_dsp_eng_prm_o = eng_prm;

  // The dispatcher takes OP and TAG from the descriptor and C' from the job event, the parameters
  // come from TBM.
  wire unused = (|mz_dsp_job_desc_i[511:272]) | (|mz_dsp_job_desc_i[263:258]) |
      (|mz_dsp_job_desc_i[255:0]);
  assign mz_dsp_idle_o = ing_idle && sch_idle;

endmodule
