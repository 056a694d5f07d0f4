// Layered LDPC decoder engine: control unit and datapath.
module mz_dec_engine #(
    parameter integer LANES  = 384,
    parameter integer HARQ_W = 8,
    parameter integer LLR_W  = 8
) (
    input wire clk,
    // The bound checkers sample reset in their disable conditions, which lint sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // command
    input  wire        mz_eng_cmd_valid_i,
    output wire        mz_eng_cmd_ready_o,
    input  wire        mz_eng_cmd_bg_i,
    input  wire [ 8:0] mz_eng_cmd_zc_i,
    input  wire [15:0] mz_eng_cmd_kp_i,
    input  wire [ 1:0] mz_eng_cmd_crc_sel_i,
    input  wire [ 7:0] mz_eng_cmd_max_iter_i,
    input  wire        mz_eng_cmd_term_en_i,
    input  wire        mz_eng_cmd_ed_en_i,
    input  wire [ 7:0] mz_eng_cmd_ed_limit_i,
    input  wire [ 9:0] mz_eng_cmd_t0_i,
    input  wire [ 7:0] mz_eng_cmd_td_i,
    input  wire [ 2:0] mz_eng_cmd_offset_i,
    input  wire [ 6:0] mz_eng_cmd_cover_cols_i,
    input  wire        mz_eng_cmd_soft_en_i,
    input  wire [15:0] mz_eng_cmd_ncb_i,
    input  wire        mz_eng_abort_i,

    // input buffer
    output wire                    mz_eng_ib_rd_en_o,
    output wire [             8:0] mz_eng_ib_rd_addr_o,
    input  wire [LANES*HARQ_W-1:0] mz_eng_ib_rd_data_i,

    // hard bits
    output wire         mz_eng_hb_valid_o,
    input  wire         mz_eng_hb_ready_i,
    output wire [127:0] mz_eng_hb_data_o,
    output wire [  7:0] mz_eng_hb_nbits_o,
    output wire         mz_eng_hb_last_o,

    // soft output
    output wire         mz_eng_so_valid_o,
    input  wire         mz_eng_so_ready_i,
    output wire [511:0] mz_eng_so_data_o,
    output wire [ 15:0] mz_eng_so_k_o,
    output wire [  6:0] mz_eng_so_count_o,
    output wire         mz_eng_so_last_o,

    // result
    output wire        mz_eng_res_valid_o,
    input  wire        mz_eng_res_ready_i,
    output wire        mz_eng_res_pass_o,
    output wire        mz_eng_res_crc_ok_o,
    output wire        mz_eng_res_syn_zero_o,
    output wire        mz_eng_res_fallback_o,
    output wire        mz_eng_res_aborted_o,
    output wire [ 7:0] mz_eng_res_iter_o,
    output wire [ 7:0] mz_eng_res_ed_iter_o,
    output wire [23:0] mz_eng_res_crc_o,
    output wire [31:0] mz_eng_res_app_writes_o,
    output wire [31:0] mz_eng_res_decided_sum_o,

    // events
    output wire mz_eng_iter_start_o,
    output wire mz_eng_iter_done_o,
    output wire mz_eng_busy_o
);

  localparam integer MAXP = 384 / LANES;
  localparam integer APP_AW = $clog2(68 * MAXP);
  localparam integer CM_AW = $clog2(46 * MAXP);
  localparam integer SH_W = $clog2(LANES + 1);

  // CONTROL TO DATAPATH
  wire [  SH_W-1:0] mz_dct_cfg_zp;
  wire [       1:0] mz_dct_cfg_log2p;
  wire [       2:0] mz_dct_cfg_offset;
  wire [       8:0] mz_dct_cfg_zc;
  wire [      15:0] mz_dct_cfg_kp;
  wire [      15:0] mz_dct_cfg_ncb;
  wire [       6:0] mz_dct_cfg_cols;
  wire              mz_dct_cm_clear;
  wire              mz_dct_rd_en;
  wire [       1:0] mz_dct_rd_mode;
  wire [APP_AW-1:0] mz_dct_rd_addr;
  wire [  SH_W-1:0] mz_dct_rd_right;
  wire [  SH_W-1:0] mz_dct_rd_left;
  wire [       4:0] mz_dct_rd_slot;
  wire [       1:0] mz_dct_rd_bank;
  wire              mz_dct_rd_first;
  wire              mz_dct_rd_last;
  wire [ CM_AW-1:0] mz_dct_rd_cm_addr;
  wire [       1:0] mz_dct_rd_word;
  wire              mz_dct_rd_skip;
  wire              mz_dct_q_rd_en;
  wire [       1:0] mz_dct_q_rd_bank;
  wire [       4:0] mz_dct_q_rd_slot;
  wire              mz_dct_q_bypass;
  wire              mz_dct_wr_en;
  wire              mz_dct_wr_same;
  wire [APP_AW-1:0] mz_dct_app_waddr;
  wire              mz_dct_ed_on;
  wire [      10:0] mz_dct_ed_thr;
  wire [       9:0] mz_dct_ed_t0;
  wire              mz_dct_ro_check;
  wire              mz_dct_ld_capture;
  wire              mz_dct_ld_en;
  wire              mz_dct_ld_zero;
  wire              mz_dct_ro_start;
  wire              mz_dct_ib_rd_en;
  wire              mz_dct_res_valid;
  wire              mz_dct_iter_start;
  wire              mz_dct_iter_done;
  wire              mz_dct_busy;

  // DATAPATH TO CONTROL
  wire              mz_ddp_ro_credit;
  wire [  SH_W-1:0] mz_ddp_kept_count;
  wire [  SH_W-1:0] mz_ddp_decide_count;
  wire [  SH_W-1:0] mz_ddp_reenable_count;
  wire              mz_ddp_hb_take;
  wire              mz_ddp_unsat;
  wire              mz_ddp_changed;
  wire              mz_ddp_hb_valid;
  wire [     127:0] mz_ddp_hb_data;
  wire [       7:0] mz_ddp_hb_nbits;
  wire              mz_ddp_hb_last;
  wire              mz_ddp_so_credit;
  wire              mz_ddp_so_done;
  wire              mz_ddp_so_valid;

  mz_dct #(
      .LANES(LANES)
  ) u_dct (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_eng_cmd_valid_i      (mz_eng_cmd_valid_i),
      .mz_dct_cmd_ready_o      (mz_eng_cmd_ready_o),
      .mz_eng_cmd_bg_i         (mz_eng_cmd_bg_i),
      .mz_eng_cmd_zc_i         (mz_eng_cmd_zc_i),
      .mz_eng_cmd_kp_i         (mz_eng_cmd_kp_i),
      .mz_eng_cmd_crc_sel_i    (mz_eng_cmd_crc_sel_i),
      .mz_eng_cmd_max_iter_i   (mz_eng_cmd_max_iter_i),
      .mz_eng_cmd_term_en_i    (mz_eng_cmd_term_en_i),
      .mz_eng_cmd_ed_en_i      (mz_eng_cmd_ed_en_i),
      .mz_eng_cmd_ed_limit_i   (mz_eng_cmd_ed_limit_i),
      .mz_eng_cmd_t0_i         (mz_eng_cmd_t0_i),
      .mz_eng_cmd_td_i         (mz_eng_cmd_td_i),
      .mz_eng_cmd_offset_i     (mz_eng_cmd_offset_i),
      .mz_eng_cmd_cover_cols_i (mz_eng_cmd_cover_cols_i),
      .mz_eng_cmd_soft_en_i    (mz_eng_cmd_soft_en_i),
      .mz_eng_cmd_ncb_i        (mz_eng_cmd_ncb_i),
      .mz_eng_abort_i          (mz_eng_abort_i),
      .mz_dct_ib_rd_en_o       (mz_dct_ib_rd_en),
      .mz_dct_ib_rd_addr_o     (mz_eng_ib_rd_addr_o),
      .mz_dct_cfg_zp_o         (mz_dct_cfg_zp),
      .mz_dct_cfg_log2p_o      (mz_dct_cfg_log2p),
      .mz_dct_cfg_offset_o     (mz_dct_cfg_offset),
      .mz_dct_cfg_zc_o         (mz_dct_cfg_zc),
      .mz_dct_cfg_kp_o         (mz_dct_cfg_kp),
      .mz_dct_cfg_ncb_o        (mz_dct_cfg_ncb),
      .mz_dct_cfg_cols_o       (mz_dct_cfg_cols),
      .mz_dct_cm_clear_o       (mz_dct_cm_clear),
      .mz_dct_rd_en_o          (mz_dct_rd_en),
      .mz_dct_rd_mode_o        (mz_dct_rd_mode),
      .mz_dct_rd_addr_o        (mz_dct_rd_addr),
      .mz_dct_rd_right_o       (mz_dct_rd_right),
      .mz_dct_rd_left_o        (mz_dct_rd_left),
      .mz_dct_rd_slot_o        (mz_dct_rd_slot),
      .mz_dct_rd_bank_o        (mz_dct_rd_bank),
      .mz_dct_rd_first_o       (mz_dct_rd_first),
      .mz_dct_rd_last_o        (mz_dct_rd_last),
      .mz_dct_rd_cm_addr_o     (mz_dct_rd_cm_addr),
      .mz_dct_rd_word_o        (mz_dct_rd_word),
      .mz_dct_rd_skip_o        (mz_dct_rd_skip),
      .mz_dct_q_rd_en_o        (mz_dct_q_rd_en),
      .mz_dct_q_rd_bank_o      (mz_dct_q_rd_bank),
      .mz_dct_q_rd_slot_o      (mz_dct_q_rd_slot),
      .mz_dct_q_bypass_o       (mz_dct_q_bypass),
      .mz_dct_wr_en_o          (mz_dct_wr_en),
      .mz_dct_wr_same_o        (mz_dct_wr_same),
      .mz_dct_app_waddr_o      (mz_dct_app_waddr),
      .mz_dct_ed_on_o          (mz_dct_ed_on),
      .mz_dct_ed_thr_o         (mz_dct_ed_thr),
      .mz_dct_ed_t0_o          (mz_dct_ed_t0),
      .mz_ddp_kept_count_i     (mz_ddp_kept_count),
      .mz_ddp_decide_count_i   (mz_ddp_decide_count),
      .mz_ddp_reenable_count_i (mz_ddp_reenable_count),
      .mz_dct_ld_capture_o     (mz_dct_ld_capture),
      .mz_dct_ld_en_o          (mz_dct_ld_en),
      .mz_dct_ld_zero_o        (mz_dct_ld_zero),
      .mz_dct_ro_start_o       (mz_dct_ro_start),
      .mz_dct_ro_check_o       (mz_dct_ro_check),
      .mz_ddp_ro_credit_i      (mz_ddp_ro_credit),
      .mz_ddp_so_credit_i      (mz_ddp_so_credit),
      .mz_ddp_so_done_i        (mz_ddp_so_done),
      .mz_ddp_unsat_i          (mz_ddp_unsat),
      .mz_ddp_changed_i        (mz_ddp_changed),
      .mz_ddp_hb_valid_i       (mz_ddp_hb_valid),
      .mz_eng_hb_ready_i       (mz_eng_hb_ready_i),
      .mz_ddp_hb_take_i        (mz_ddp_hb_take),
      .mz_ddp_hb_data_i        (mz_ddp_hb_data),
      .mz_ddp_hb_nbits_i       (mz_ddp_hb_nbits),
      .mz_ddp_hb_last_i        (mz_ddp_hb_last),
      .mz_dct_res_valid_o      (mz_dct_res_valid),
      .mz_eng_res_ready_i      (mz_eng_res_ready_i),
      .mz_dct_res_pass_o       (mz_eng_res_pass_o),
      .mz_dct_res_crc_ok_o     (mz_eng_res_crc_ok_o),
      .mz_dct_res_syn_zero_o   (mz_eng_res_syn_zero_o),
      .mz_dct_res_fallback_o   (mz_eng_res_fallback_o),
      .mz_dct_res_aborted_o    (mz_eng_res_aborted_o),
      .mz_dct_res_iter_o       (mz_eng_res_iter_o),
      .mz_dct_res_ed_iter_o    (mz_eng_res_ed_iter_o),
      .mz_dct_res_crc_o        (mz_eng_res_crc_o),
      .mz_dct_res_app_writes_o (mz_eng_res_app_writes_o),
      .mz_dct_res_decided_sum_o(mz_eng_res_decided_sum_o),
      .mz_dct_iter_start_o     (mz_dct_iter_start),
      .mz_dct_iter_done_o      (mz_dct_iter_done),
      .mz_dct_busy_o           (mz_dct_busy)
  );

  mz_ddp #(
      .LANES (LANES),
      .HARQ_W(HARQ_W),
      .LLR_W (LLR_W)
  ) u_ddp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dct_cfg_zp_i        (mz_dct_cfg_zp),
      .mz_dct_cfg_log2p_i     (mz_dct_cfg_log2p),
      .mz_dct_cfg_offset_i    (mz_dct_cfg_offset),
      .mz_dct_cfg_zc_i        (mz_dct_cfg_zc),
      .mz_dct_cfg_kp_i        (mz_dct_cfg_kp),
      .mz_dct_cfg_ncb_i       (mz_dct_cfg_ncb),
      .mz_dct_cfg_cols_i      (mz_dct_cfg_cols),
      .mz_dct_cm_clear_i      (mz_dct_cm_clear),
      .mz_dct_rd_en_i         (mz_dct_rd_en),
      .mz_dct_rd_mode_i       (mz_dct_rd_mode),
      .mz_dct_rd_addr_i       (mz_dct_rd_addr),
      .mz_dct_rd_right_i      (mz_dct_rd_right),
      .mz_dct_rd_left_i       (mz_dct_rd_left),
      .mz_dct_rd_slot_i       (mz_dct_rd_slot),
      .mz_dct_rd_bank_i       (mz_dct_rd_bank),
      .mz_dct_rd_first_i      (mz_dct_rd_first),
      .mz_dct_rd_last_i       (mz_dct_rd_last),
      .mz_dct_rd_cm_addr_i    (mz_dct_rd_cm_addr),
      .mz_dct_rd_word_i       (mz_dct_rd_word),
      .mz_dct_rd_skip_i       (mz_dct_rd_skip),
      .mz_dct_q_rd_en_i       (mz_dct_q_rd_en),
      .mz_dct_q_rd_bank_i     (mz_dct_q_rd_bank),
      .mz_dct_q_rd_slot_i     (mz_dct_q_rd_slot),
      .mz_dct_q_bypass_i      (mz_dct_q_bypass),
      .mz_dct_wr_en_i         (mz_dct_wr_en),
      .mz_dct_wr_same_i       (mz_dct_wr_same),
      .mz_dct_app_waddr_i     (mz_dct_app_waddr),
      .mz_dct_ed_on_i         (mz_dct_ed_on),
      .mz_dct_ed_thr_i        (mz_dct_ed_thr),
      .mz_dct_ed_t0_i         (mz_dct_ed_t0),
      .mz_ddp_kept_count_o    (mz_ddp_kept_count),
      .mz_ddp_decide_count_o  (mz_ddp_decide_count),
      .mz_ddp_reenable_count_o(mz_ddp_reenable_count),
      .mz_dct_ld_capture_i    (mz_dct_ld_capture),
      .mz_dct_ld_en_i         (mz_dct_ld_en),
      .mz_dct_ld_zero_i       (mz_dct_ld_zero),
      .mz_eng_ib_rd_data_i    (mz_eng_ib_rd_data_i),
      .mz_dct_ro_start_i      (mz_dct_ro_start),
      .mz_dct_ro_check_i      (mz_dct_ro_check),
      .mz_ddp_ro_credit_o     (mz_ddp_ro_credit),
      .mz_ddp_unsat_o         (mz_ddp_unsat),
      .mz_ddp_changed_o       (mz_ddp_changed),
      .mz_ddp_hb_valid_o      (mz_ddp_hb_valid),
      .mz_eng_hb_ready_i      (mz_eng_hb_ready_i),
      .mz_ddp_hb_take_o       (mz_ddp_hb_take),
      .mz_ddp_hb_data_o       (mz_ddp_hb_data),
      .mz_ddp_hb_nbits_o      (mz_ddp_hb_nbits),
      .mz_ddp_hb_last_o       (mz_ddp_hb_last),
      .mz_ddp_so_credit_o     (mz_ddp_so_credit),
      .mz_ddp_so_done_o       (mz_ddp_so_done),
      .mz_ddp_so_valid_o      (mz_ddp_so_valid),
      .mz_eng_so_ready_i      (mz_eng_so_ready_i),
      .mz_ddp_so_data_o       (mz_eng_so_data_o),
      .mz_ddp_so_k_o          (mz_eng_so_k_o),
      .mz_ddp_so_count_o      (mz_eng_so_count_o),
      .mz_ddp_so_last_o       (mz_eng_so_last_o)
  );

  // Valid outputs and pulses are held low while reset is asserted, also before its first clock edge.
  assign mz_eng_hb_valid_o = rst_n && mz_ddp_hb_valid;
  assign mz_eng_res_valid_o = rst_n && mz_dct_res_valid;
  assign mz_eng_ib_rd_en_o = rst_n && mz_dct_ib_rd_en;
  assign mz_eng_iter_start_o = rst_n && mz_dct_iter_start;
  assign mz_eng_iter_done_o = rst_n && mz_dct_iter_done;
  assign mz_eng_busy_o = rst_n && mz_dct_busy;
  assign mz_eng_hb_data_o = mz_ddp_hb_data;
  assign mz_eng_hb_nbits_o = mz_ddp_hb_nbits;
  assign mz_eng_hb_last_o = mz_ddp_hb_last;
  assign mz_eng_so_valid_o = rst_n && mz_ddp_so_valid;

endmodule
