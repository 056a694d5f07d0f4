// Encoder core: word store, shift reduction, rotation, row sums, code-word columns and headers.
module mz_enc_core #(
    parameter integer LANES = 384
) (
    input wire clk,
    input wire rst_n,

    // CODE BLOCKS FROM THE LOADER
    input  wire        mz_enc_meta_valid_i,
    output wire        mz_enc_meta_ready_o,
    input  wire        mz_enc_meta_skip_i,
    input  wire        mz_enc_meta_end_i,
    input  wire        mz_enc_meta_quiet_i,
    input  wire        mz_enc_meta_bank_i,
    input  wire [ 5:0] mz_enc_meta_job_i,
    input  wire [ 7:0] mz_enc_meta_cb_i,
    input  wire        mz_enc_meta_first_i,
    input  wire        mz_enc_meta_last_i,
    input  wire        mz_enc_meta_bg_i,
    input  wire [ 8:0] mz_enc_meta_zc_i,
    input  wire [15:0] mz_enc_meta_kp_i,
    input  wire [15:0] mz_enc_meta_k_i,
    input  wire [15:0] mz_enc_meta_ncb_i,
    input  wire [15:0] mz_enc_meta_e_i,
    input  wire [ 3:0] mz_enc_meta_qm_i,
    input  wire [ 1:0] mz_enc_meta_rv_i,
    input  wire [63:0] mz_enc_meta_out_addr_i,
    input  wire [31:0] mz_enc_meta_bit_offset_i,
    input  wire [ 7:0] mz_enc_meta_num_cb_i,
    input  wire [23:0] mz_enc_meta_tb_crc_i,
    input  wire        mz_enc_meta_rd_err_i,
    output reg         mz_enc_release_valid_o,    // pulse: the bank may be loaded again
    output reg         mz_enc_release_bank_o,

    // WORD STORE WRITES FROM THE LOADER
    input  wire             mz_enc_load_wr_valid_i,
    output wire             mz_enc_load_wr_ready_o,
    input  wire             mz_enc_load_wr_bank_i,
    input  wire [      4:0] mz_enc_load_wr_col_i,
    input  wire [      1:0] mz_enc_load_wr_pass_i,
    input  wire [LANES-1:0] mz_enc_load_wr_data_i,

    // CODE-WORD BUFFERS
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

    // A block of queues 1 to 7 was taken and has not written its first column
    output wire mz_enc_core_held_o,

    output wire mz_enc_core_idle_o
);

  localparam integer COL_BITS = 384;
  localparam integer MAX_PASSES = COL_BITS / LANES;
  localparam integer PASS_W = (MAX_PASSES == 4) ? 2 : (MAX_PASSES == 2) ? 1 : 0;
  localparam integer ADDR_W = 6 + PASS_W;  // bank, column, pass
  localparam integer DEPTH = 64 * MAX_PASSES;
  localparam integer META_W = 229;
  // Field positions of a meta word
  localparam integer M_RD_ERR = 0;
  localparam integer M_TB_CRC = 1;
  localparam integer M_NUM_CB = 25;
  localparam integer M_BIT_OFFSET = 33;
  localparam integer M_OUT_ADDR = 65;
  localparam integer M_RV = 129;
  localparam integer M_QM = 131;
  localparam integer M_E = 135;
  localparam integer M_NCB = 151;
  localparam integer M_K = 167;
  localparam integer M_KP = 183;
  localparam integer M_ZC = 199;
  localparam integer M_BG = 208;
  localparam integer M_LAST = 209;
  localparam integer M_FIRST = 210;
  localparam integer M_CB = 211;
  localparam integer M_JOB = 219;
  localparam integer M_BANK = 225;
  localparam integer M_SKIP = 226;
  localparam integer M_END = 227;
  localparam integer M_QUIET = 228;

  // META FIFO
  wire [META_W-1:0] meta_push = {
    mz_enc_meta_quiet_i,
    mz_enc_meta_end_i,
    mz_enc_meta_skip_i,
    mz_enc_meta_bank_i,
    mz_enc_meta_job_i,
    mz_enc_meta_cb_i,
    mz_enc_meta_first_i,
    mz_enc_meta_last_i,
    mz_enc_meta_bg_i,
    mz_enc_meta_zc_i,
    mz_enc_meta_kp_i,
    mz_enc_meta_k_i,
    mz_enc_meta_ncb_i,
    mz_enc_meta_e_i,
    mz_enc_meta_qm_i,
    mz_enc_meta_rv_i,
    mz_enc_meta_out_addr_i,
    mz_enc_meta_bit_offset_i,
    mz_enc_meta_num_cb_i,
    mz_enc_meta_tb_crc_i,
    mz_enc_meta_rd_err_i
  };
  wire [META_W-1:0] meta;
  wire meta_valid;
  wire meta_pop;
  wire [1:0] meta_count;

  mz_fifo #(
      .DEPTH(2),
      .WIDTH(META_W)
  ) u_meta (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_enc_meta_valid_i),
      .push_ready(mz_enc_meta_ready_o),
      .push_data (meta_push),
      .pop_valid (meta_valid),
      .pop_ready (meta_pop),
      .pop_data  (meta),
      .count     (meta_count)
  );

  wire           meta_skip = meta[M_SKIP];
  wire           meta_end = meta[M_END];
  wire           meta_quiet = meta[M_QUIET];  // a block not scheduled: its read error, no header
  wire           meta_bank = meta[M_BANK];
  wire    [ 5:0] meta_job = meta[M_JOB+:6];
  wire    [ 7:0] meta_cb = meta[M_CB+:8];
  wire           meta_first = meta[M_FIRST];
  wire           meta_last = meta[M_LAST];
  wire           meta_bg = meta[M_BG];
  wire    [ 8:0] meta_zc = meta[M_ZC+:9];
  wire    [15:0] meta_kp = meta[M_KP+:16];
  wire    [15:0] meta_k = meta[M_K+:16];
  wire    [15:0] meta_ncb = meta[M_NCB+:16];
  wire    [15:0] meta_e = meta[M_E+:16];
  wire    [ 3:0] meta_qm = meta[M_QM+:4];
  wire    [ 1:0] meta_rv = meta[M_RV+:2];
  wire    [63:0] meta_out_addr = meta[M_OUT_ADDR+:64];
  wire    [31:0] meta_bit_offset = meta[M_BIT_OFFSET+:32];
  wire    [ 7:0] meta_num_cb = meta[M_NUM_CB+:8];
  wire    [23:0] meta_tb_crc = meta[M_TB_CRC+:24];
  wire           meta_rd_err = meta[M_RD_ERR];

  // LIFTING SIZE
  // The set is (a - 1) / 2 for the odd factor a of Zc = a 2^j, and P the passes per column.
  reg     [ 2:0] meta_set;
  wire    [11:0] zc_wide = {3'd0, meta_zc};
  integer        bit_index;

  always @(*) begin
    meta_set = 3'd0;
    for (bit_index = 8; bit_index >= 0; bit_index = bit_index - 1) begin
      if (meta_zc[bit_index] && ((meta_zc & ((9'd1 << bit_index) - 9'd1)) == 9'd0)) begin
        meta_set = zc_wide[bit_index+1+:3];
      end
    end
  end

  wire [1:0] meta_log2p = ({1'b0, meta_zc} > 10'd2 * LANES[9:0]) ? 2'd2 :
      ({1'b0, meta_zc} > LANES[9:0]) ? 2'd1 : 2'd0;

  // CODE-BLOCK CONTROL
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg  [1:0] state_q;
  reg        buf_q;
  reg        bg_q;
  reg  [8:0] zc_q;
  reg  [8:0] zp_q;
  reg  [1:0] log2p_q;
  reg  [2:0] set_q;
  reg        bank_q;
  reg        hdr_valid_q;
  wire       seq_busy;
  wire       hdr_free = !hdr_valid_q || mz_rmt_cb_ready_i;
  wire       start = (state_q == ST_IDLE) && meta_valid && !meta_skip && mz_rmt_cw_free_i[buf_q];
  wire       skip_out = (state_q == ST_IDLE) && meta_valid && meta_skip && (hdr_free || meta_quiet);
  wire       quiet_out = skip_out && meta_quiet;
  wire       block_out = (state_q == ST_DONE) && hdr_free;

  assign meta_pop = skip_out || block_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= ST_IDLE;
      buf_q                  <= 1'b0;
      bg_q                   <= 1'b0;
      zc_q                   <= 9'd2;
      zp_q                   <= 9'd2;
      log2p_q                <= 2'd0;
      set_q                  <= 3'd0;
      bank_q                 <= 1'b0;
      mz_enc_release_valid_o <= 1'b0;
      mz_enc_release_bank_o  <= 1'b0;
    end else begin
      mz_enc_release_valid_o <= block_out;
      mz_enc_release_bank_o  <= bank_q;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_RUN;
            bg_q    <= meta_bg;
            zc_q    <= meta_zc;
            zp_q    <= meta_zc >> meta_log2p;
            log2p_q <= meta_log2p;
            set_q   <= meta_set;
            bank_q  <= meta_bank;
          end
        end
        ST_RUN: begin
          if (!seq_busy) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          if (block_out) begin
            state_q <= ST_IDLE;
            buf_q   <= !buf_q;
          end
        end
      endcase
    end
  end

  // SEQUENCER
  wire       s0_valid;
  wire [4:0] s0_col;
  wire [8:0] s0_edge;
  wire       s0_no_shift;
  wire       s0_negate;
  wire [1:0] s0_pass;
  wire       s0_first;
  wire       s0_last;
  wire       s0_final;
  wire       s0_out_en;
  wire [6:0] s0_out_col;
  wire       s0_store_en;
  wire [4:0] s0_store_col;
  wire       settled;
  wire       drained;

  mz_enc_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_enc_seq_start_i    (start),
      .mz_enc_seq_bg_i       (meta_bg),
      .mz_enc_seq_last_pass_i((2'd1 << meta_log2p) - 2'd1),
      .mz_enc_seq_busy_o     (seq_busy),
      .mz_enc_seq_settled_i  (settled),
      .mz_enc_seq_drained_i  (drained),
      .mz_enc_seq_valid_o    (s0_valid),
      .mz_enc_seq_col_o      (s0_col),
      .mz_enc_seq_edge_o     (s0_edge),
      .mz_enc_seq_no_shift_o (s0_no_shift),
      .mz_enc_seq_negate_o   (s0_negate),
      .mz_enc_seq_pass_o     (s0_pass),
      .mz_enc_seq_first_o    (s0_first),
      .mz_enc_seq_last_o     (s0_last),
      .mz_enc_seq_final_o    (s0_final),
      .mz_enc_seq_out_en_o   (s0_out_en),
      .mz_enc_seq_out_col_o  (s0_out_col),
      .mz_enc_seq_store_en_o (s0_store_en),
      .mz_enc_seq_store_col_o(s0_store_col)
  );

  // ROW CONTROL PIPELINE
  // Fields that ride with an op to its row sum
  localparam integer CTRL_W = 19;
  localparam integer R_PASS = 0;  // 2 bits
  localparam integer R_STORE_COL = 2;  // 5 bits
  localparam integer R_STORE_EN = 7;
  localparam integer R_OUT_COL = 8;  // 7 bits
  localparam integer R_OUT_EN = 15;
  localparam integer R_FINAL = 16;
  localparam integer R_LAST = 17;
  localparam integer R_FIRST = 18;
  localparam integer STAGES = 9;

  wire [CTRL_W-1:0] s0_ctrl = {
    s0_first, s0_last, s0_final, s0_out_en, s0_out_col, s0_store_en, s0_store_col, s0_pass
  };
  reg [CTRL_W-1:0] ctrl_q[1:STAGES];
  reg [STAGES:1] valid_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-1:1], s0_valid};
    end
  end

  always @(posedge clk) begin
    ctrl_q[1] <= s0_ctrl;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      ctrl_q[stage] <= ctrl_q[stage-1];
    end
  end

  // SHIFT
  wire [8:0] shift_s4;
  reg  [4:0] col_q     [1:4];

  always @(posedge clk) begin
    col_q[1] <= s0_col;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      col_q[stage] <= col_q[stage-1];
    end
  end

  mz_enc_shift u_shift (
      .clk                       (clk),
      .mz_enc_shift_bg_i         (bg_q),
      .mz_enc_shift_set_i        (set_q),
      .mz_enc_shift_zc_i         (zc_q),
      .mz_enc_shift_edge_s0_i    (s0_edge),
      .mz_enc_shift_no_shift_s0_i(s0_no_shift),
      .mz_enc_shift_negate_s0_i  (s0_negate),
      .mz_enc_shift_amount_s4_o  (shift_s4)
  );

  // PASS SPLIT AND READ ADDRESS
  // Pass p of a rotation by s reads pass t = (p + s) mod P of the column and rotates it by
  // (p + s) div P within Zc / P lanes.
  wire [1:0] pass_s4 = ctrl_q[4][R_PASS+:2];
  wire [9:0] pass_sum = {1'b0, shift_s4} + {8'd0, pass_s4};
  wire [1:0] pass_mask = (2'd1 << log2p_q) - 2'd1;
  // The amount reaches Zc / P only when p + s wraps, and the rotator takes a full turn as none.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] rotate_raw = pass_sum >> log2p_q;  // at most Zc / P, so bit 9 is zero
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] rotate_s5 = rotate_raw[8:0];
  wire [1:0] read_pass = pass_sum[1:0] & pass_mask;
  reg [ADDR_W-1:0] raddr_s5_q;
  reg [8:0] rotate_s5_q;
  reg [8:0] rotate_s6_q;

  // Word {bank, column} * MAX_PASSES + pass
  function [ADDR_W-1:0] store_addr;
    input bank;
    input [4:0] col;
    input [1:0] pass;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [7:0] wide;  // bits above ADDR_W are zero
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = ({2'd0, bank, col} << PASS_W) | {6'd0, pass};
      store_addr = wide[ADDR_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    raddr_s5_q  <= store_addr(bank_q, col_q[4], read_pass);
    rotate_s5_q <= rotate_s5;
    rotate_s6_q <= rotate_s5_q;
  end

  // WORD STORE
  wire [LANES-1:0] rdata_s6;
  wire [LANES-1:0] result_s8;
  wire store_write = valid_q[9] && ctrl_q[9][R_STORE_EN];
  reg [LANES-1:0] result_s9_q;
  wire [ADDR_W-1:0] waddr = store_write ? store_addr(
      bank_q, ctrl_q[9][R_STORE_COL+:5], ctrl_q[9][R_PASS+:2]
  ) : store_addr(
      mz_enc_load_wr_bank_i, mz_enc_load_wr_col_i, mz_enc_load_wr_pass_i
  );
  wire [LANES-1:0] wdata = store_write ? result_s9_q : mz_enc_load_wr_data_i;

  assign mz_enc_load_wr_ready_o = !store_write;

  mz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LANES),
      .LANES(1)
  ) u_store (
      .clk  (clk),
      .re   (valid_q[5]),
      .raddr(raddr_s5_q),
      .rdata(rdata_s6),
      .we   (store_write || mz_enc_load_wr_valid_i),
      .waddr(waddr),
      .wdata(wdata)
  );

  // ROTATION
  mz_enc_rot #(
      .LANES   (LANES),
      .AMOUNT_W(9)
  ) u_rot (
      .clk                   (clk),
      .mz_enc_rot_data_s1_i  (rdata_s6),
      .mz_enc_rot_width_s1_i (zp_q),
      .mz_enc_rot_amount_s1_i(rotate_s6_q),
      .mz_enc_rot_data_s3_o  (result_s8)
  );

  // ROW SUMS
  reg  [LANES-1:0] sum_q;
  wire [LANES-1:0] sum_next = ctrl_q[8][R_FIRST] ? result_s8 : sum_q ^ result_s8;

  always @(posedge clk) begin
    if (valid_q[8]) begin
      sum_q <= sum_next;
    end
    if (valid_q[8] && ctrl_q[8][R_LAST]) begin
      result_s9_q <= sum_next;
    end
  end

  // The row control of stage 9 is kept only for ops that end a row.
  wire                        row_s9 = valid_q[9] && ctrl_q[9][R_LAST];
  wire                        out_s9 = row_s9 && ctrl_q[9][R_OUT_EN];
  wire                        final_s9 = ctrl_q[9][R_FINAL];
  wire [                 6:0] out_col_s9 = ctrl_q[9][R_OUT_COL+:7];
  wire [                 1:0] pass_s9 = ctrl_q[9][R_PASS+:2];

  // CODE-WORD COLUMNS
  wire cw_valid;

  mz_enc_cols #(
      .LANES(LANES)
  ) u_cols (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_enc_cols_out_i    (out_s9),
      .mz_enc_cols_final_i  (final_s9),
      .mz_enc_cols_pass_i   (pass_s9),
      .mz_enc_cols_col_i    (out_col_s9),
      .mz_enc_cols_sum_i    (result_s9_q),
      .mz_enc_cols_buf_i    (buf_q),
      .mz_enc_cols_log2p_i  (log2p_q),
      .mz_enc_cols_wr_en_o  (cw_valid),
      .mz_enc_cols_wr_buf_o (mz_enc_cw_wr_buf_o),
      .mz_enc_cols_wr_col_o (mz_enc_cw_wr_col_o),
      .mz_enc_cols_wr_data_o(mz_enc_cw_wr_data_o)
  );

  assign mz_enc_cw_wr_en_o = cw_valid;

  // BARRIERS
  // An op issued now reads the store six cycles on, after the write of any op already in stage 4.
  assign settled = !(s0_valid || valid_q[1] || valid_q[2] || valid_q[3]);
  assign drained = !(s0_valid || (|valid_q) || cw_valid);

  // HELD BLOCKS
  reg  [1:0] held_q;
  reg        no_column_q;  // the running block has written no column
  reg        low_queue_q;  // the running block is of queues 1 to 7
  wire       meta_taken = mz_enc_meta_valid_i && mz_enc_meta_ready_o;
  wire       held_push = meta_taken && !mz_enc_meta_skip_i && (mz_enc_meta_job_i[5:3] != 3'd0);
  wire       held_pop = cw_valid && no_column_q && low_queue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 2'd0;
      no_column_q <= 1'b0;
      low_queue_q <= 1'b0;
    end else begin
      held_q <= held_q + {1'b0, held_push} - {1'b0, held_pop};
      if (start) begin
        no_column_q <= 1'b1;
        low_queue_q <= (meta_job[5:3] != 3'd0);
      end else if (cw_valid) begin
        no_column_q <= 1'b0;
      end
    end
  end

  assign mz_enc_core_held_o = (held_q != 2'd0);

  // HEADERS
  reg  [63:0] rd_err_seen_q;
  wire        rd_err_out = meta_rd_err || (!meta_first && rd_err_seen_q[meta_job]);
  reg         hdr_buf_q;
  reg  [ 5:0] hdr_job_q;
  reg  [ 7:0] hdr_cb_q;
  reg         hdr_first_q;
  reg         hdr_last_q;
  reg         hdr_bg_q;
  reg  [ 8:0] hdr_zc_q;
  reg  [15:0] hdr_kp_q;
  reg  [15:0] hdr_k_q;
  reg  [15:0] hdr_ncb_q;
  reg  [15:0] hdr_e_q;
  reg  [ 3:0] hdr_qm_q;
  reg  [ 1:0] hdr_rv_q;
  reg  [63:0] hdr_out_addr_q;
  reg  [31:0] hdr_bit_offset_q;
  reg         hdr_skip_q;
  reg         hdr_end_q;
  reg  [ 7:0] hdr_num_cb_q;
  reg  [23:0] hdr_tb_crc_q;
  reg         hdr_in_rd_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q   <= 1'b0;
      rd_err_seen_q <= 64'd0;
    end else begin
      if (meta_pop) begin
        rd_err_seen_q[meta_job] <= rd_err_out;
      end
      if (meta_pop && !quiet_out) begin
        hdr_valid_q <= 1'b1;
      end else if (mz_rmt_cb_ready_i) begin
        hdr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (meta_pop && !quiet_out) begin
      hdr_buf_q        <= skip_out ? 1'b0 : buf_q;
      hdr_job_q        <= meta_job;
      hdr_cb_q         <= meta_cb;
      hdr_first_q      <= meta_first;
      hdr_last_q       <= meta_last;
      hdr_bg_q         <= meta_bg;
      hdr_zc_q         <= meta_zc;
      hdr_kp_q         <= meta_kp;
      hdr_k_q          <= meta_k;
      hdr_ncb_q        <= meta_ncb;
      hdr_e_q          <= meta_e;
      hdr_qm_q         <= meta_qm;
      hdr_rv_q         <= meta_rv;
      hdr_out_addr_q   <= meta_out_addr;
      hdr_bit_offset_q <= meta_bit_offset;
      hdr_skip_q       <= meta_skip;
      hdr_end_q        <= meta_end;
      hdr_num_cb_q     <= meta_num_cb;
      hdr_tb_crc_q     <= meta_tb_crc;
      hdr_in_rd_err_q  <= rd_err_out;
    end
  end

  assign mz_enc_cb_valid_o = hdr_valid_q;
  assign mz_enc_cb_buf_o = hdr_buf_q;
  assign mz_enc_cb_job_o = hdr_job_q;
  assign mz_enc_cb_cb_o = hdr_cb_q;
  assign mz_enc_cb_first_o = hdr_first_q;
  assign mz_enc_cb_last_o = hdr_last_q;
  assign mz_enc_cb_bg_o = hdr_bg_q;
  assign mz_enc_cb_zc_o = hdr_zc_q;
  assign mz_enc_cb_kp_o = hdr_kp_q;
  assign mz_enc_cb_k_o = hdr_k_q;
  assign mz_enc_cb_ncb_o = hdr_ncb_q;
  assign mz_enc_cb_e_o = hdr_e_q;
  assign mz_enc_cb_qm_o = hdr_qm_q;
  assign mz_enc_cb_rv_o = hdr_rv_q;
  assign mz_enc_cb_out_addr_o = hdr_out_addr_q;
  assign mz_enc_cb_bit_offset_o = hdr_bit_offset_q;
  assign mz_enc_cb_skip_o = hdr_skip_q;
  assign mz_enc_cb_end_o = hdr_end_q;
  assign mz_enc_cb_num_cb_o = hdr_num_cb_q;
  assign mz_enc_cb_tb_crc_o = hdr_tb_crc_q;
  assign mz_enc_cb_in_rd_err_o = hdr_in_rd_err_q;

  assign mz_enc_core_idle_o = (state_q == ST_IDLE) && (meta_count == 2'd0) && !hdr_valid_q &&
      !seq_busy && drained;

endmodule
