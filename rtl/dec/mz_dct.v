// Decoder control: command setup, APP load, layer schedule with scoreboard, iteration decision, early decision and readout.
module mz_dct #(
    parameter integer LANES = 384,
    parameter integer MAXP = 384 / LANES,  // derived, never overridden
    parameter integer APP_AW = $clog2(68 * MAXP),  // derived, never overridden
    parameter integer CM_AW = $clog2(46 * MAXP),  // derived, never overridden
    parameter integer SH_W = $clog2(LANES + 1)  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // command
    input  wire        mz_eng_cmd_valid_i,
    output wire        mz_dct_cmd_ready_o,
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
    output wire       mz_dct_ib_rd_en_o,
    output wire [8:0] mz_dct_ib_rd_addr_o,

    // datapath configuration
    output wire [SH_W-1:0] mz_dct_cfg_zp_o,
    output wire [     1:0] mz_dct_cfg_log2p_o,
    output wire [     2:0] mz_dct_cfg_offset_o,
    output wire [     8:0] mz_dct_cfg_zc_o,
    output wire [    15:0] mz_dct_cfg_kp_o,
    output wire [    15:0] mz_dct_cfg_ncb_o,
    output wire [     6:0] mz_dct_cfg_cols_o,
    output wire            mz_dct_cm_clear_o,

    // phase 1 read issue
    output wire              mz_dct_rd_en_o,
    output wire [       1:0] mz_dct_rd_mode_o,
    output wire [APP_AW-1:0] mz_dct_rd_addr_o,
    output wire [  SH_W-1:0] mz_dct_rd_right_o,
    output wire [  SH_W-1:0] mz_dct_rd_left_o,
    output wire [       4:0] mz_dct_rd_slot_o,
    output wire [       1:0] mz_dct_rd_bank_o,
    output wire              mz_dct_rd_first_o,
    output wire              mz_dct_rd_last_o,
    output wire [ CM_AW-1:0] mz_dct_rd_cm_addr_o,
    output wire [       1:0] mz_dct_rd_word_o,
    output wire              mz_dct_rd_skip_o,     // soft readout word issued without a read

    // phase 2
    output wire              mz_dct_q_rd_en_o,
    output wire [       1:0] mz_dct_q_rd_bank_o,
    output wire [       4:0] mz_dct_q_rd_slot_o,
    output wire              mz_dct_q_bypass_o,
    output wire              mz_dct_wr_en_o,
    output wire              mz_dct_wr_same_o,
    output wire [APP_AW-1:0] mz_dct_app_waddr_o,  // write or load address

    // early decision
    output wire            mz_dct_ed_on_o,
    output wire [    10:0] mz_dct_ed_thr_o,
    output wire [     9:0] mz_dct_ed_t0_o,
    input  wire [SH_W-1:0] mz_ddp_kept_count_i,
    input  wire [SH_W-1:0] mz_ddp_decide_count_i,
    input  wire [SH_W-1:0] mz_ddp_reenable_count_i,

    // APP load
    output wire mz_dct_ld_capture_o,
    output wire mz_dct_ld_en_o,
    output wire mz_dct_ld_zero_o,

    // readout
    output wire mz_dct_ro_start_o,
    output wire mz_dct_ro_check_o,
    input  wire mz_ddp_ro_credit_i,
    input  wire mz_ddp_so_credit_i,
    input  wire mz_ddp_so_done_i,

    // datapath status
    input wire mz_ddp_unsat_i,
    input wire mz_ddp_changed_i,

    // hard bits at the port
    input wire         mz_ddp_hb_valid_i,
    input wire         mz_eng_hb_ready_i,
    input wire         mz_ddp_hb_take_i,
    input wire [127:0] mz_ddp_hb_data_i,
    input wire [  7:0] mz_ddp_hb_nbits_i,
    input wire         mz_ddp_hb_last_i,

    // result
    output wire        mz_dct_res_valid_o,
    input  wire        mz_eng_res_ready_i,
    output wire        mz_dct_res_pass_o,
    output wire        mz_dct_res_crc_ok_o,
    output wire        mz_dct_res_syn_zero_o,
    output wire        mz_dct_res_fallback_o,
    output wire        mz_dct_res_aborted_o,
    output wire [ 7:0] mz_dct_res_iter_o,
    output wire [ 7:0] mz_dct_res_ed_iter_o,
    output wire [23:0] mz_dct_res_crc_o,
    output wire [31:0] mz_dct_res_app_writes_o,
    output wire [31:0] mz_dct_res_decided_sum_o,

    // events
    output wire mz_dct_iter_start_o,
    output wire mz_dct_iter_done_o,
    output wire mz_dct_busy_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_SETUP = 4'd1;
  localparam [3:0] S_LOAD = 4'd2;
  localparam [3:0] S_DECODE = 4'd3;
  localparam [3:0] S_SWEEP = 4'd4;
  localparam [3:0] S_READOUT = 4'd5;
  localparam [3:0] S_RESULT = 4'd6;
  localparam [3:0] S_CHECK = 4'd7;  // CRC of a passing early-decision iteration
  localparam [3:0] S_RESTART = 4'd8;  // fallback from the decoder input

  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_SWEEP = 2'd1;
  localparam [1:0] MODE_READOUT = 2'd2;
  localparam [1:0] MODE_SOFT = 2'd3;

  localparam integer APP_DEPTH = MZ_MAX_COLS * MAXP;
  localparam integer MAX_DEG = 19;
  localparam integer Q_BANKS = MZ_DEC_Q_BANKS;
  localparam integer OPEN_W = 3;
  localparam [OPEN_W-1:0] OPEN_MAX = Q_BANKS[OPEN_W-1:0];

  // The first Q read of a sub-layer may come DEPTH - 2 cycles after its last read issue, when its
  // minima are final.
  localparam integer ELIG_DELAY = MZ_DEC_DEPTH - 2;

  generate
    if (MZ_DEC_DEPTH < 6) begin : g_depth_below_pipeline
      mz_dec_depth_below_pipeline u_error ();
    end
    if (MZ_DEC_DRAIN_GAP < 2) begin : g_drain_gap_below_pipeline
      mz_dec_drain_gap_below_pipeline u_error ();
    end
  endgenerate

  reg  [ 3:0] state_q;

  wire        cmd_fire = mz_eng_cmd_valid_i && mz_dct_cmd_ready_o;

  // COMMAND
  reg         cmd_bg_q;
  reg  [ 8:0] cmd_zc_q;
  reg  [15:0] cmd_kp_q;
  reg  [ 1:0] cmd_crc_sel_q;
  reg  [ 7:0] cmd_max_iter_q;
  reg  [ 2:0] cmd_offset_q;
  reg  [ 6:0] cmd_cover_q;
  reg         cmd_soft_q;
  reg  [15:0] cmd_ncb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_bg_q       <= 1'b0;
      cmd_zc_q       <= 9'd0;
      cmd_kp_q       <= 16'd0;
      cmd_crc_sel_q  <= 2'd0;
      cmd_max_iter_q <= 8'd0;
      cmd_offset_q   <= 3'd0;
      cmd_cover_q    <= 7'd0;
      cmd_soft_q     <= 1'b0;
      cmd_ncb_q      <= 16'd0;
    end else if (cmd_fire) begin
      cmd_bg_q       <= mz_eng_cmd_bg_i;
      cmd_zc_q       <= mz_eng_cmd_zc_i;
      cmd_kp_q       <= mz_eng_cmd_kp_i;
      cmd_crc_sel_q  <= mz_eng_cmd_crc_sel_i;
      cmd_max_iter_q <= mz_eng_cmd_max_iter_i;
      cmd_offset_q   <= mz_eng_cmd_offset_i;
      cmd_cover_q    <= mz_eng_cmd_cover_cols_i;
      cmd_soft_q     <= mz_eng_cmd_soft_en_i;
      cmd_ncb_q      <= mz_eng_cmd_ncb_i;
    end
  end

  // SETUP AND APP LOAD
  wire [  SH_W-1:0] cfg_zp;
  wire [       1:0] cfg_log2p;
  wire [       2:0] cfg_set;
  wire [       5:0] cfg_layers;
  wire              load_done;
  wire [APP_AW-1:0] load_next_addr;
  wire              load_ib_rd_en;
  wire [       8:0] load_ib_rd_addr;

  wire              clear_block = (state_q == S_SETUP);
  wire              clear_decode = clear_block || (state_q == S_RESTART);

  // EDGE SEQUENCE
  reg               gen_start;
  reg  [       1:0] gen_mode;
  reg  [       7:0] gen_iters;
  reg               gen_flush;
  wire              gen_soft;
  wire              issue;
  wire              head_valid;
  wire [APP_AW-1:0] head_addr;
  wire [  SH_W-1:0] head_rot;
  wire [       4:0] head_slot;
  wire [       4:0] head_pos;
  wire [       4:0] head_wslot;
  wire [       4:0] head_deg;
  wire [       1:0] head_bank;
  wire              head_first;
  wire              head_last;
  wire              head_layer_first;
  wire              head_iter_first;
  wire              head_iter_last;
  wire              head_ipar;
  wire              head_soft;
  wire              next_valid;
  wire [APP_AW-1:0] next_addr;

  mz_dec_edgegen #(
      .LANES(LANES)
  ) u_edgegen (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .mz_dec_edgegen_cfg_bg_i          (cmd_bg_q),
      .mz_dec_edgegen_cfg_set_i         (cfg_set),
      .mz_dec_edgegen_cfg_zc_i          (cmd_zc_q),
      .mz_dec_edgegen_cfg_zp_i          (cfg_zp),
      .mz_dec_edgegen_cfg_log2p_i       (cfg_log2p),
      .mz_dec_edgegen_cfg_layers_i      (cfg_layers),
      .mz_dec_edgegen_cfg_kp_i          (cmd_kp_q),
      .mz_dec_edgegen_cfg_ncb_i         (cmd_ncb_q),
      .mz_dec_edgegen_start_i           (gen_start),
      .mz_dec_edgegen_mode_i            (gen_mode),
      .mz_dec_edgegen_iters_i           (gen_iters),
      .mz_dec_edgegen_soft_i            (gen_soft),
      .mz_dec_edgegen_flush_i           (gen_flush),
      .mz_dec_edgegen_pop_i             (issue),
      .mz_dec_edgegen_head_valid_o      (head_valid),
      .mz_dec_edgegen_head_addr_o       (head_addr),
      .mz_dec_edgegen_head_rot_o        (head_rot),
      .mz_dec_edgegen_head_slot_o       (head_slot),
      .mz_dec_edgegen_head_pos_o        (head_pos),
      .mz_dec_edgegen_head_wslot_o      (head_wslot),
      .mz_dec_edgegen_head_deg_o        (head_deg),
      .mz_dec_edgegen_head_bank_o       (head_bank),
      .mz_dec_edgegen_head_cm_addr_o    (mz_dct_rd_cm_addr_o),
      .mz_dec_edgegen_head_word_o       (mz_dct_rd_word_o),
      .mz_dec_edgegen_head_first_o      (head_first),
      .mz_dec_edgegen_head_last_o       (head_last),
      .mz_dec_edgegen_head_layer_first_o(head_layer_first),
      .mz_dec_edgegen_head_iter_first_o (head_iter_first),
      .mz_dec_edgegen_head_iter_last_o  (head_iter_last),
      .mz_dec_edgegen_head_ipar_o       (head_ipar),
      .mz_dec_edgegen_head_soft_o       (head_soft),
      .mz_dec_edgegen_next_valid_o      (next_valid),
      .mz_dec_edgegen_next_addr_o       (next_addr)
  );

  mz_dec_setup #(
      .LANES (LANES),
      .APP_AW(APP_AW)
  ) u_setup (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .mz_dec_setup_cmd_bg_i      (cmd_bg_q),
      .mz_dec_setup_cmd_zc_i      (cmd_zc_q),
      .mz_dec_setup_cmd_cover_i   (cmd_cover_q),
      .mz_dec_setup_setup_i       (clear_block),
      .mz_dec_setup_clear_i       (clear_decode),
      .mz_dec_setup_load_i        (state_q == S_LOAD),
      .mz_dec_setup_cfg_zp_o      (cfg_zp),
      .mz_dec_setup_cfg_log2p_o   (cfg_log2p),
      .mz_dec_setup_cfg_set_o     (cfg_set),
      .mz_dec_setup_cfg_layers_o  (cfg_layers),
      .mz_dec_setup_ib_rd_en_o    (load_ib_rd_en),
      .mz_dec_setup_ib_rd_addr_o  (load_ib_rd_addr),
      .mz_dec_setup_ld_capture_o  (mz_dct_ld_capture_o),
      .mz_dec_setup_ld_en_o       (mz_dct_ld_en_o),
      .mz_dec_setup_ld_next_addr_o(load_next_addr),
      .mz_dec_setup_ld_zero_o     (mz_dct_ld_zero_o),
      .mz_dec_setup_load_done_o   (load_done)
  );

  // SCOREBOARD AND STORED ROTATION
  wire                 write_issue;
  wire [   APP_AW-1:0] write_addr;
  wire                 write_next;
  wire [   APP_AW-1:0] write_next_addr;
  wire [     SH_W-1:0] write_rot;
  wire                 decode_issue;
  wire                 look_ok;
  wire                 head_pend;
  wire                 head_same;
  wire [     SH_W-1:0] right_amount;
  wire [     SH_W-1:0] left_amount;
  wire [APP_DEPTH-1:0] pend_words;

  mz_dec_sboard #(
      .LANES(LANES)
  ) u_sboard (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mz_dec_sboard_clear_i     (clear_decode),
      .mz_dec_sboard_zp_i        (cfg_zp),
      .mz_dec_sboard_start_i     (gen_start),
      .mz_dec_sboard_head_valid_i(head_valid),
      .mz_dec_sboard_head_addr_i (head_addr),
      .mz_dec_sboard_head_rot_i  (head_rot),
      .mz_dec_sboard_next_valid_i(next_valid),
      .mz_dec_sboard_next_addr_i (next_addr),
      .mz_dec_sboard_pop_i       (issue),
      .mz_dec_sboard_read_i      (decode_issue),
      .mz_dec_sboard_write_i     (write_issue),
      .mz_dec_sboard_write_addr_i(write_addr),
      .mz_dec_sboard_write_rot_i (write_rot),
      .mz_dec_sboard_head_ok_o   (look_ok),
      .mz_dec_sboard_head_pend_o (head_pend),
      .mz_dec_sboard_head_same_o (head_same),
      .mz_dec_sboard_right_o     (right_amount),
      .mz_dec_sboard_left_o      (left_amount),
      .mz_dec_sboard_pend_o      (pend_words)
  );

  // ISSUE
  reg aborting_q;
  wire cont;
  reg [OPEN_W-1:0] open_q;
  // The abort input is registered first, because it arrives late in the cycle and the issue and the edge
  // queue start behind it are deep.
  reg abort_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_q <= 1'b0;
    end else begin
      abort_in_q <= mz_eng_abort_i;
    end
  end

  wire abort_now = aborting_q || abort_in_q;
  wire abort_stop = head_layer_first && abort_now;

  assign decode_issue = (state_q == S_DECODE) && head_valid && look_ok && !head_pend &&
      (!head_first || open_q < OPEN_MAX) && (!head_iter_first || cont) && !abort_stop;
  wire sweep_issue = (state_q == S_SWEEP) && head_valid && look_ok && !abort_stop;
  wire reading_out = (state_q == S_READOUT) || (state_q == S_CHECK);
  wire column_credit = head_soft ? mz_ddp_so_credit_i : mz_ddp_ro_credit_i;
  wire readout_issue = reading_out && head_valid && look_ok && (!head_first || column_credit);

  assign issue = decode_issue || sweep_issue || readout_issue;

  wire [1:0] read_mode = (state_q == S_SWEEP) ? MODE_SWEEP : !reading_out ? MODE_DECODE :
      head_soft ? MODE_SOFT : MODE_READOUT;

  // SOFT READOUT INPUT WORDS
  // The input buffer is idle during the readout. The words of columns past the loaded ones are neither
  // read from the APP memory nor from the input buffer, because those columns were never loaded and
  // their soft values are zero.
  wire [6:0] cfg_cols = (cmd_bg_q ? 7'd10 : 7'd22) + {1'b0, cfg_layers};
  wire [8:0] cfg_words = {2'd0, cfg_cols} << cfg_log2p;
  wire soft_skip = reading_out && head_soft && ({{(9 - APP_AW) {1'b0}}, head_addr} >= cfg_words);
  wire soft_ib_rd = readout_issue && head_soft && !soft_skip;

  assign mz_dct_ib_rd_en_o = load_ib_rd_en || soft_ib_rd;
  assign mz_dct_ib_rd_addr_o = soft_ib_rd ? {{(9 - APP_AW) {1'b0}}, head_addr} : load_ib_rd_addr;

  assign mz_dct_rd_en_o = issue && !soft_skip;
  assign mz_dct_rd_skip_o = issue && soft_skip;
  assign mz_dct_rd_mode_o = read_mode;
  assign mz_dct_rd_addr_o = head_addr;
  assign mz_dct_rd_right_o = right_amount;
  assign mz_dct_rd_left_o = left_amount;
  assign mz_dct_rd_slot_o = head_slot;
  assign mz_dct_rd_bank_o = head_bank;
  assign mz_dct_rd_first_o = head_first;
  assign mz_dct_rd_last_o = head_last;

  // PHASE 2
  wire write_last;
  wire write_iter_last;
  wire write_ipar;

  mz_dec_wrseq #(
      .APP_AW    (APP_AW),
      .SH_W      (SH_W),
      .Q_BANKS   (Q_BANKS),
      .MAX_DEG   (MAX_DEG),
      .ELIG_DELAY(ELIG_DELAY)
  ) u_wrseq (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .mz_dec_wrseq_issue_i          (decode_issue),
      .mz_dec_wrseq_issue_addr_i     (head_addr),
      .mz_dec_wrseq_issue_rot_i      (head_rot),
      .mz_dec_wrseq_issue_same_i     (head_same),
      .mz_dec_wrseq_issue_slot_i     (head_slot),
      .mz_dec_wrseq_issue_pos_i      (head_pos),
      .mz_dec_wrseq_issue_wslot_i    (head_wslot),
      .mz_dec_wrseq_issue_deg_i      (head_deg),
      .mz_dec_wrseq_issue_bank_i     (head_bank),
      .mz_dec_wrseq_issue_last_i     (head_last),
      .mz_dec_wrseq_issue_ipar_i     (head_ipar),
      .mz_dec_wrseq_issue_iter_last_i(head_iter_last),
      .mz_dec_wrseq_q_rd_en_o        (mz_dct_q_rd_en_o),
      .mz_dec_wrseq_q_rd_bank_o      (mz_dct_q_rd_bank_o),
      .mz_dec_wrseq_q_rd_slot_o      (mz_dct_q_rd_slot_o),
      .mz_dec_wrseq_q_bypass_o       (mz_dct_q_bypass_o),
      .mz_dec_wrseq_wr_en_o          (write_issue),
      .mz_dec_wrseq_wr_addr_o        (write_addr),
      .mz_dec_wrseq_wr_next_en_o     (write_next),
      .mz_dec_wrseq_wr_next_addr_o   (write_next_addr),
      .mz_dec_wrseq_wr_rot_o         (write_rot),
      .mz_dec_wrseq_wr_same_o        (mz_dct_wr_same_o),
      .mz_dec_wrseq_wr_last_o        (write_last),
      .mz_dec_wrseq_wr_iter_last_o   (write_iter_last),
      .mz_dec_wrseq_wr_ipar_o        (write_ipar)
  );

  assign mz_dct_wr_en_o = write_issue;

  // APP WRITE ADDRESS
  // The address pins of every APP macro are driven from this register, chosen a cycle ahead from the
  // stages before the write and the load, because a select there loaded the whole row.
  reg [APP_AW-1:0] app_waddr_q;

  always @(posedge clk) begin
    app_waddr_q <= write_next ? write_next_addr : load_next_addr;
  end

  assign mz_dct_app_waddr_o = app_waddr_q;

  // ITERATION DECISION AND EARLY-DECISION PASS
  wire        eval_sweep;
  wire        eval_iter_last;
  wire        read_idle;
  wire        iter_begin = decode_issue && head_iter_first;
  wire        iter_end = write_issue && write_iter_last;
  wire        decide_passed;
  wire        decode_end;
  wire        ed_check;
  wire [ 7:0] iter_finished;
  reg         crc_first_q;
  wire        check_end;
  wire        check_restart;
  wire        check_readout;
  wire        crc_zero;
  wire [23:0] crc_remainder;
  wire        end_limit;
  wire        end_crc;
  wire        count_busy;

  mz_dct_ed #(
      .SH_W(SH_W)
  ) u_ed (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .mz_dct_ed_cmd_max_iter_i   (cmd_max_iter_q),
      .mz_dct_ed_cmd_fire_i       (cmd_fire),
      .mz_dct_ed_cmd_term_i       (mz_eng_cmd_term_en_i),
      .mz_dct_ed_cmd_ed_i         (mz_eng_cmd_ed_en_i),
      .mz_dct_ed_cmd_ed_limit_i   (mz_eng_cmd_ed_limit_i),
      .mz_dct_ed_cmd_t0_i         (mz_eng_cmd_t0_i),
      .mz_dct_ed_cmd_td_i         (mz_eng_cmd_td_i),
      .mz_dct_ed_zp_i             (cfg_zp),
      .mz_dct_ed_clear_i          (clear_block),
      .mz_dct_ed_restart_i        (state_q == S_RESTART),
      .mz_dct_ed_abort_i          (abort_now),
      .mz_dct_ed_issue_i          (issue),
      .mz_dct_ed_issue_mode_i     (read_mode),
      .mz_dct_ed_issue_last_i     (head_last),
      .mz_dct_ed_issue_ipar_i     (head_ipar),
      .mz_dct_ed_issue_iter_last_i(head_iter_last),
      .mz_dct_ed_iter_begin_i     (iter_begin),
      .mz_dct_ed_write_i          (write_issue),
      .mz_dct_ed_write_ipar_i     (write_ipar),
      .mz_dct_ed_iter_end_i       (iter_end),
      .mz_dct_ed_unsat_i          (mz_ddp_unsat_i),
      .mz_dct_ed_changed_i        (mz_ddp_changed_i),
      .mz_dct_ed_kept_count_i     (mz_ddp_kept_count_i),
      .mz_dct_ed_decide_count_i   (mz_ddp_decide_count_i),
      .mz_dct_ed_reenable_count_i (mz_ddp_reenable_count_i),
      .mz_dct_ed_eval_sweep_o     (eval_sweep),
      .mz_dct_ed_eval_iter_last_o (eval_iter_last),
      .mz_dct_ed_read_idle_o      (read_idle),
      .mz_dct_ed_cont_o           (cont),
      .mz_dct_ed_passed_o         (decide_passed),
      .mz_dct_ed_decode_end_o     (decode_end),
      .mz_dct_ed_ed_check_o       (ed_check),
      .mz_dct_ed_iter_started_o   (mz_dct_res_iter_o),
      .mz_dct_ed_iter_finished_o  (iter_finished),
      .mz_dct_ed_check_i          (state_q == S_CHECK),
      .mz_dct_ed_crc_clear_i      (crc_first_q),
      .mz_dct_ed_crc_sel_i        (cmd_crc_sel_q),
      .mz_dct_ed_hb_take_i        (mz_ddp_hb_take_i),
      .mz_dct_ed_hb_data_i        (mz_ddp_hb_data_i),
      .mz_dct_ed_hb_nbits_i       (mz_ddp_hb_nbits_i),
      .mz_dct_ed_hb_last_i        (mz_ddp_hb_last_i),
      .mz_dct_ed_check_end_o      (check_end),
      .mz_dct_ed_check_restart_o  (check_restart),
      .mz_dct_ed_check_readout_o  (check_readout),
      .mz_dct_ed_crc_zero_o       (crc_zero),
      .mz_dct_ed_crc_o            (crc_remainder),
      .mz_dct_ed_ed_on_o          (mz_dct_ed_on_o),
      .mz_dct_ed_ed_thr_o         (mz_dct_ed_thr_o),
      .mz_dct_ed_ed_t0_o          (mz_dct_ed_t0_o),
      .mz_dct_ed_ed_iter_o        (mz_dct_res_ed_iter_o),
      .mz_dct_ed_fallback_o       (mz_dct_res_fallback_o),
      .mz_dct_ed_app_writes_o     (mz_dct_res_app_writes_o),
      .mz_dct_ed_decided_sum_o    (mz_dct_res_decided_sum_o),
      .mz_dct_ed_end_limit_o      (end_limit),
      .mz_dct_ed_end_crc_o        (end_crc),
      .mz_dct_ed_count_busy_o     (count_busy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {OPEN_W{1'b0}};
    end else if (clear_decode) begin
      open_q <= {OPEN_W{1'b0}};
    end else begin
      open_q <= open_q + (decode_issue && head_first) - (write_issue && write_last);
    end
  end

  // CONTROL
  reg  sweep_unsat_q;
  reg  syn_zero_q;
  reg  aborted_q;
  reg  hb_done_q;
  reg  so_done_q;

  wire hb_fire = mz_ddp_hb_take_i;
  wire hb_done = (hb_fire && mz_ddp_hb_last_i) || hb_done_q;
  wire so_done = !cmd_soft_q || mz_ddp_so_done_i || so_done_q;
  // An abort can reach the result while the lane counts of the last writes are still on their way.
  wire res_valid = (state_q == S_RESULT) && !count_busy;
  wire res_fire = res_valid && mz_eng_res_ready_i;
  wire abort_drained = aborting_q && (open_q == {OPEN_W{1'b0}}) && read_idle;

  always @(*) begin
    gen_start = 1'b0;
    gen_mode  = MODE_DECODE;
    gen_iters = 8'd1;
    gen_flush = 1'b0;
    case (state_q)
      S_SETUP: begin
        gen_start = 1'b1;
        gen_iters = cmd_max_iter_q;
      end
      S_RESTART: begin
        gen_start = 1'b1;
        gen_iters = cmd_max_iter_q - iter_finished;
      end
      S_DECODE: begin
        if (abort_drained || (decode_end && abort_now)) begin
          gen_flush = 1'b1;
        end else if (decode_end) begin
          gen_start = 1'b1;
          gen_mode  = decide_passed ? MODE_READOUT : MODE_SWEEP;
        end
      end
      S_SWEEP: begin
        if (abort_drained) begin
          gen_flush = 1'b1;
        end else if (eval_sweep && eval_iter_last) begin
          gen_start = 1'b1;
          gen_mode  = MODE_READOUT;
        end
      end
      S_CHECK: begin
        if (check_readout) begin
          gen_start = 1'b1;
          gen_mode  = MODE_READOUT;
        end else if (check_end) begin
          gen_flush = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  assign mz_dct_ro_start_o = gen_start && (gen_mode == MODE_READOUT);

  // The readout into the CRC alone has no soft part.
  assign gen_soft = cmd_soft_q && !(state_q == S_DECODE && ed_check);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= S_IDLE;
      aborting_q    <= 1'b0;
      sweep_unsat_q <= 1'b0;
      syn_zero_q    <= 1'b0;
      aborted_q     <= 1'b0;
      crc_first_q   <= 1'b0;
      hb_done_q     <= 1'b0;
      so_done_q     <= 1'b0;
    end else begin
      if ((state_q == S_DECODE || state_q == S_SWEEP) && head_valid && head_layer_first && abort_in_q) begin
        aborting_q <= 1'b1;
      end
      if (hb_fire) begin
        crc_first_q <= 1'b0;
      end
      case (state_q)
        S_IDLE: begin
          if (cmd_fire) begin
            state_q <= S_SETUP;
          end
        end
        S_SETUP: begin
          state_q       <= S_LOAD;
          aborting_q    <= 1'b0;
          sweep_unsat_q <= 1'b0;
          syn_zero_q    <= 1'b0;
          aborted_q     <= 1'b0;
        end
        S_RESTART: begin
          state_q <= S_LOAD;
        end
        S_LOAD: begin
          if (load_done) begin
            state_q <= S_DECODE;
          end
        end
        S_DECODE: begin
          if (abort_drained || (decode_end && abort_now)) begin
            state_q   <= S_RESULT;
            aborted_q <= 1'b1;
          end else if (decode_end && ed_check) begin
            state_q     <= S_CHECK;
            crc_first_q <= 1'b1;
          end else if (decode_end && decide_passed) begin
            state_q     <= S_READOUT;
            syn_zero_q  <= 1'b1;
            crc_first_q <= 1'b1;
          end else if (decode_end) begin
            state_q <= S_SWEEP;
          end
        end
        S_SWEEP: begin
          if (abort_drained) begin
            state_q   <= S_RESULT;
            aborted_q <= 1'b1;
          end else if (eval_sweep && eval_iter_last) begin
            state_q     <= S_READOUT;
            syn_zero_q  <= !(sweep_unsat_q || mz_ddp_unsat_i);
            crc_first_q <= 1'b1;
          end else if (eval_sweep && mz_ddp_unsat_i) begin
            sweep_unsat_q <= 1'b1;
          end
        end
        S_CHECK: begin
          if (check_end && abort_now) begin
            state_q   <= S_RESULT;
            aborted_q <= 1'b1;
          end else if (check_restart) begin
            state_q <= S_RESTART;
          end else if (check_readout) begin
            state_q     <= S_READOUT;
            syn_zero_q  <= 1'b1;
            crc_first_q <= 1'b1;
          end
        end
        S_READOUT: begin
          if (hb_done && so_done) begin
            state_q   <= S_RESULT;
            hb_done_q <= 1'b0;
            so_done_q <= 1'b0;
          end else begin
            hb_done_q <= hb_done;
            so_done_q <= cmd_soft_q && so_done;
          end
        end
        S_RESULT: begin
          if (res_fire) begin
            state_q <= S_IDLE;
          end
        end
        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // OUTPUTS
  // Ready is held low while reset is asserted, and is high from the first cycle after it.
  assign mz_dct_cmd_ready_o = rst_n && (state_q == S_IDLE);
  assign mz_dct_busy_o = (state_q != S_IDLE);
  assign mz_dct_iter_start_o = iter_begin;
  assign mz_dct_iter_done_o = iter_end;
  assign mz_dct_res_valid_o = res_valid;
  assign mz_dct_res_pass_o = !aborted_q && syn_zero_q && crc_zero;
  assign mz_dct_res_crc_ok_o = !aborted_q && crc_zero;
  assign mz_dct_res_syn_zero_o = !aborted_q && syn_zero_q;
  assign mz_dct_res_aborted_o = aborted_q;
  assign mz_dct_res_crc_o = aborted_q ? 24'd0 : crc_remainder;

  assign mz_dct_ro_check_o = (state_q == S_CHECK);

  assign mz_dct_cfg_zp_o = cfg_zp;
  assign mz_dct_cfg_log2p_o = cfg_log2p;
  assign mz_dct_cfg_offset_o = cmd_offset_q;
  assign mz_dct_cfg_zc_o = cmd_zc_q;
  assign mz_dct_cfg_kp_o = cmd_kp_q;
  assign mz_dct_cfg_ncb_o = cmd_ncb_q;
  assign mz_dct_cfg_cols_o = cfg_cols;
  assign mz_dct_cm_clear_o = clear_decode;

endmodule
