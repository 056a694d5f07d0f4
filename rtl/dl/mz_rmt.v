// Downlink rate matcher: code-word buffers, bit selection, bit interleaving and the output stream.
module mz_rmt (
    input wire clk,
    input wire rst_n,

    // CODE-WORD WRITES
    input  wire         mz_enc_cw_wr_en_i,
    input  wire         mz_enc_cw_wr_buf_i,
    input  wire [  6:0] mz_enc_cw_wr_col_i,
    input  wire [383:0] mz_enc_cw_wr_data_i,
    output wire [  1:0] mz_rmt_cw_free_o,

    // CODE BLOCKS
    input  wire        mz_enc_cb_valid_i,
    output wire        mz_rmt_cb_ready_o,
    input  wire        mz_enc_cb_buf_i,
    input  wire [ 5:0] mz_enc_cb_job_i,
    input  wire [ 7:0] mz_enc_cb_cb_i,
    input  wire        mz_enc_cb_first_i,
    input  wire        mz_enc_cb_last_i,
    input  wire        mz_enc_cb_bg_i,
    input  wire [ 8:0] mz_enc_cb_zc_i,
    input  wire [15:0] mz_enc_cb_kp_i,
    input  wire [15:0] mz_enc_cb_k_i,
    input  wire [15:0] mz_enc_cb_ncb_i,
    input  wire [15:0] mz_enc_cb_e_i,
    input  wire [ 3:0] mz_enc_cb_qm_i,
    input  wire [ 1:0] mz_enc_cb_rv_i,
    input  wire [63:0] mz_enc_cb_out_addr_i,
    input  wire [31:0] mz_enc_cb_bit_offset_i,
    input  wire        mz_enc_cb_skip_i,
    input  wire        mz_enc_cb_end_i,   // with skip: the job ends normally, its last block unsent
    input  wire [ 7:0] mz_enc_cb_num_cb_i,
    input  wire [23:0] mz_enc_cb_tb_crc_i,
    input  wire        mz_enc_cb_in_rd_err_i,

    // DMA WRITE CLIENT
    output wire         mz_rmt_wrreq_valid_o,
    input  wire         mz_rmt_wrreq_ready_i,
    output wire [ 63:0] mz_rmt_wrreq_addr_o,
    output wire [ 15:0] mz_rmt_wrreq_beats_o,
    output wire [  3:0] mz_rmt_wrreq_id_o,
    output wire [ 15:0] mz_rmt_wrreq_tag_o,
    input  wire         mz_rmt_wrreq_issued_i,  // pulse: a request's last burst went to AW
    output wire         mz_rmt_wr_valid_o,
    input  wire         mz_rmt_wr_ready_i,
    output wire [511:0] mz_rmt_wr_data_o,
    output wire [ 63:0] mz_rmt_wr_strb_o,

    // COMPLETION
    output wire         mz_rmt_done_valid_o,
    input  wire         mz_rmt_done_ready_i,
    output wire [  5:0] mz_rmt_done_job_o,
    output wire [511:0] mz_rmt_done_rec_o,
    output wire         mz_rmt_idle_o
);

  localparam CW_DEPTH = 136;  // two buffers of 68 columns
  localparam CW_HALF = 68;
  localparam TPS_DEPTH = 144;  // two buffers of 72 words per bank
  localparam TPS_BANKS = 8;
  localparam [16:0] THIRD = 17'd43691;  // ceil(2^17 / 3), exact for multiples of 3 below 2^16

  localparam [2:0] IN_EMPTY = 3'd0;
  localparam [2:0] IN_START = 3'd1;
  localparam [2:0] IN_K0 = 3'd2;
  localparam [2:0] IN_COLUMN = 3'd3;
  localparam [2:0] IN_READY = 3'd4;

  // INTAKE
  reg  [ 2:0] in_state_q;
  reg         in_buf_q;
  reg  [ 5:0] in_job_q;
  reg         in_first_q;
  reg         in_last_q;
  reg         in_bg_q;
  reg  [ 8:0] in_zc_q;
  reg  [15:0] in_kp_q;
  reg  [15:0] in_k_q;
  reg  [15:0] in_ncb_q;
  reg  [15:0] in_e_q;
  reg  [ 3:0] in_qm_q;
  reg  [ 1:0] in_rv_q;
  reg  [63:0] in_out_addr_q;
  reg  [31:0] in_bit_offset_q;
  reg         in_skip_q;
  reg         in_end_q;
  reg  [ 7:0] in_num_cb_q;
  reg  [23:0] in_tb_crc_q;
  reg         in_rd_err_q;
  reg  [15:0] in_row_bits_q;
  reg  [ 6:0] in_row_stride_q;
  reg  [15:0] in_k0_q;
  reg  [15:0] in_rem_q;  // k0 left to divide by Zc
  reg  [ 5:0] in_quot_q;
  reg  [ 2:0] in_step_q;
  reg  [ 1:0] held_q;  // code-word buffers handed over and not yet walked

  wire        cb_fire = mz_enc_cb_valid_i && mz_rmt_cb_ready_o;
  wire        k0_in_ready;
  wire        k0_valid;
  wire [ 5:0] unused_k0_job;
  wire [15:0] k0;
  wire        k0_idle;

  reg         in_open_q;  // low in reset and the cycle after, so cb_ready stays low

  assign mz_rmt_cb_ready_o = in_open_q && (in_state_q == IN_EMPTY);
  assign mz_rmt_cw_free_o  = ~held_q;

  mz_tbm_k0 u_k0 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_tbm_k0_in_valid_i (in_state_q == IN_START),
      .mz_tbm_k0_in_ready_o (k0_in_ready),
      .mz_tbm_k0_in_job_i   (in_job_q),
      .mz_tbm_k0_in_rv_i    (in_rv_q),
      .mz_tbm_k0_in_bg_i    (in_bg_q),
      .mz_tbm_k0_in_ncb_i   (in_ncb_q),
      .mz_tbm_k0_in_zc_i    (in_zc_q),
      .mz_tbm_k0_out_valid_o(k0_valid),
      .mz_tbm_k0_out_job_o  (unused_k0_job),
      .mz_tbm_k0_out_k0_o   (k0),
      .mz_tbm_k0_idle_o     (k0_idle)
  );

  // ROW LENGTH E / Qm
  wire [15:0] half_e = {1'b0, in_e_q[15:1]};
  wire [32:0] third_product = {17'd0, half_e} * {16'd0, THIRD};
  reg  [15:0] row_bits;

  always @(*) begin
    case (in_qm_q)
      4'd2:    row_bits = half_e;
      4'd4:    row_bits = {2'd0, in_e_q[15:2]};
      4'd6:    row_bits = third_product[32:17];
      4'd8:    row_bits = {3'd0, in_e_q[15:3]};
      default: row_bits = in_e_q;
    endcase
  end

  // COLUMN OF K0
  // k0 is a multiple of Zc below 57 Zc, so six restoring steps give k0 / Zc.
  wire    [15:0] zc_step = {7'd0, in_zc_q} << in_step_q;
  wire           zc_take = (in_rem_q >= zc_step);

  // WALK START
  reg     [ 1:0] tps_full_q;
  reg            wbuf_q;
  reg            rbuf_q;
  reg            walk_buf_q;
  reg            walk_tbuf_q;
  wire           walk_idle;
  wire           walk_done;
  wire           start = (in_state_q == IN_READY) && walk_idle && !tps_full_q[wbuf_q];
  wire           walk_start = start && !in_skip_q;

  // TRANSPOSER BUFFER PARAMETERS
  reg            blk_skip_q [0:1];
  reg            blk_end_q [0:1];
  reg     [ 5:0] blk_job_q [0:1];
  reg            blk_first_q [0:1];
  reg            blk_last_q [0:1];
  reg     [ 3:0] blk_qm_q [0:1];
  reg     [15:0] blk_e_q [0:1];
  reg     [15:0] blk_row_bits_q [0:1];
  reg     [ 6:0] blk_row_stride_q [0:1];
  reg     [63:0] blk_out_addr_q [0:1];
  reg     [31:0] blk_bit_offset_q [0:1];
  reg     [ 7:0] blk_num_cb_q [0:1];
  reg     [23:0] blk_tb_crc_q [0:1];
  reg            blk_in_rd_err_q [0:1];

  wire           blk_take;
  wire           blk_release;

  integer        index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q      <= IN_EMPTY;
      in_open_q       <= 1'b0;
      in_buf_q        <= 1'b0;
      in_job_q        <= 6'd0;
      in_first_q      <= 1'b0;
      in_last_q       <= 1'b0;
      in_bg_q         <= 1'b0;
      in_zc_q         <= 9'd0;
      in_kp_q         <= 16'd0;
      in_k_q          <= 16'd0;
      in_ncb_q        <= 16'd0;
      in_e_q          <= 16'd0;
      in_qm_q         <= 4'd0;
      in_rv_q         <= 2'd0;
      in_out_addr_q   <= 64'd0;
      in_bit_offset_q <= 32'd0;
      in_skip_q       <= 1'b0;
      in_end_q        <= 1'b0;
      in_num_cb_q     <= 8'd0;
      in_tb_crc_q     <= 24'd0;
      in_rd_err_q     <= 1'b0;
      in_row_bits_q   <= 16'd0;
      in_row_stride_q <= 7'd0;
      in_k0_q         <= 16'd0;
      in_rem_q        <= 16'd0;
      in_quot_q       <= 6'd0;
      in_step_q       <= 3'd0;
      held_q          <= 2'd0;
      tps_full_q      <= 2'd0;
      wbuf_q          <= 1'b0;
      rbuf_q          <= 1'b0;
      walk_buf_q      <= 1'b0;
      walk_tbuf_q     <= 1'b0;
      for (index = 0; index < 2; index = index + 1) begin
        blk_skip_q[index]       <= 1'b0;
        blk_end_q[index]        <= 1'b0;
        blk_job_q[index]        <= 6'd0;
        blk_first_q[index]      <= 1'b0;
        blk_last_q[index]       <= 1'b0;
        blk_qm_q[index]         <= 4'd0;
        blk_e_q[index]          <= 16'd0;
        blk_row_bits_q[index]   <= 16'd0;
        blk_row_stride_q[index] <= 7'd0;
        blk_out_addr_q[index]   <= 64'd0;
        blk_bit_offset_q[index] <= 32'd0;
        blk_num_cb_q[index]     <= 8'd0;
        blk_tb_crc_q[index]     <= 24'd0;
        blk_in_rd_err_q[index]  <= 1'b0;
      end
    end else begin
      in_open_q <= 1'b1;

      // ACCEPT
      if (cb_fire) begin
        in_buf_q        <= mz_enc_cb_buf_i;
        in_job_q        <= mz_enc_cb_job_i;
        in_first_q      <= mz_enc_cb_first_i;
        in_last_q       <= mz_enc_cb_last_i;
        in_bg_q         <= mz_enc_cb_bg_i;
        in_zc_q         <= mz_enc_cb_zc_i;
        in_kp_q         <= mz_enc_cb_kp_i;
        in_k_q          <= mz_enc_cb_k_i;
        in_ncb_q        <= mz_enc_cb_ncb_i;
        in_e_q          <= mz_enc_cb_e_i;
        in_qm_q         <= mz_enc_cb_qm_i;
        in_rv_q         <= mz_enc_cb_rv_i;
        in_out_addr_q   <= mz_enc_cb_out_addr_i;
        in_bit_offset_q <= mz_enc_cb_bit_offset_i;
        in_skip_q       <= mz_enc_cb_skip_i;
        in_end_q        <= mz_enc_cb_end_i;
        in_num_cb_q     <= mz_enc_cb_num_cb_i;
        in_tb_crc_q     <= mz_enc_cb_tb_crc_i;
        in_rd_err_q     <= mz_enc_cb_in_rd_err_i;
        in_state_q      <= mz_enc_cb_skip_i ? IN_READY : IN_START;
        if (!mz_enc_cb_skip_i) begin
          held_q[mz_enc_cb_buf_i] <= 1'b1;
        end
      end

      // K0 AND ITS COLUMN
      case (in_state_q)
        IN_START: begin
          in_row_bits_q <= row_bits;
          if (k0_in_ready) begin
            in_state_q <= IN_K0;
          end
        end
        IN_K0: begin
          in_row_stride_q <= in_row_bits_q[15:9] + {6'd0, (in_row_bits_q[8:0] != 9'd0)};
          if (k0_valid) begin
            in_k0_q    <= k0;
            in_rem_q   <= k0;
            in_quot_q  <= 6'd0;
            in_step_q  <= 3'd5;
            in_state_q <= IN_COLUMN;
          end
        end
        IN_COLUMN: begin
          if (zc_take) begin
            in_rem_q <= in_rem_q - zc_step;
          end
          in_quot_q[in_step_q] <= zc_take;
          in_step_q <= in_step_q - 3'd1;
          if (in_step_q == 3'd0) begin
            in_state_q <= IN_READY;
          end
        end
        IN_READY: begin
          if (start) begin
            in_state_q <= IN_EMPTY;
          end
        end
        default: begin
        end
      endcase

      // WALK AND TRANSPOSER BUFFERS
      if (start) begin
        wbuf_q                   <= !wbuf_q;
        walk_buf_q               <= in_buf_q;
        walk_tbuf_q              <= wbuf_q;
        blk_skip_q[wbuf_q]       <= in_skip_q;
        blk_end_q[wbuf_q]        <= in_end_q;
        blk_job_q[wbuf_q]        <= in_job_q;
        blk_first_q[wbuf_q]      <= in_first_q;
        blk_last_q[wbuf_q]       <= in_last_q;
        blk_qm_q[wbuf_q]         <= in_qm_q;
        blk_e_q[wbuf_q]          <= in_e_q;
        blk_row_bits_q[wbuf_q]   <= in_row_bits_q;
        blk_row_stride_q[wbuf_q] <= in_row_stride_q;
        blk_out_addr_q[wbuf_q]   <= in_out_addr_q;
        blk_bit_offset_q[wbuf_q] <= in_bit_offset_q;
        blk_num_cb_q[wbuf_q]     <= in_num_cb_q;
        blk_tb_crc_q[wbuf_q]     <= in_tb_crc_q;
        blk_in_rd_err_q[wbuf_q]  <= in_rd_err_q;
        if (in_skip_q) begin
          tps_full_q[wbuf_q] <= 1'b1;
        end
      end
      if (walk_done) begin
        held_q[walk_buf_q]      <= 1'b0;
        tps_full_q[walk_tbuf_q] <= 1'b1;
      end
      if (blk_take) begin
        rbuf_q <= !rbuf_q;
      end
      if (blk_release) begin
        tps_full_q[!rbuf_q] <= 1'b0;
      end
    end
  end

  // CODE-WORD BUFFERS
  wire cw_re;
  wire [7:0] cw_raddr;
  wire [383:0] cw_rdata;
  wire [  7:0] cw_waddr = mz_enc_cw_wr_buf_i ? ({1'b0, mz_enc_cw_wr_col_i} + CW_HALF[7:0]) :
      {1'b0, mz_enc_cw_wr_col_i};

  mz_ram_1r1w #(
      .DEPTH(CW_DEPTH),
      .WIDTH(384)
  ) u_cw (
      .clk  (clk),
      .re   (cw_re),
      .raddr(cw_raddr),
      .rdata(cw_rdata),
      .we   (mz_enc_cw_wr_en_i),
      .waddr(cw_waddr),
      .wdata(mz_enc_cw_wr_data_i)
  );

  // BIT SELECTION
  wire [  7:0] tps_we;
  wire [ 63:0] tps_waddr;
  wire [511:0] tps_wdata;

  mz_rmt_walk u_walk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_rmt_walk_start_i     (walk_start),
      .mz_rmt_walk_buf_i       (in_buf_q),
      .mz_rmt_walk_tbuf_i      (wbuf_q),
      .mz_rmt_walk_zc_i        (in_zc_q),
      .mz_rmt_walk_kp_i        (in_kp_q),
      .mz_rmt_walk_k_i         (in_k_q),
      .mz_rmt_walk_ncb_i       (in_ncb_q),
      .mz_rmt_walk_e_i         (in_e_q),
      .mz_rmt_walk_qm_i        (in_qm_q),
      .mz_rmt_walk_row_bits_i  (in_row_bits_q),
      .mz_rmt_walk_row_stride_i(in_row_stride_q),
      .mz_rmt_walk_k0_i        (in_k0_q),
      .mz_rmt_walk_col0_i      ({1'b0, in_quot_q} + 7'd2),
      .mz_rmt_walk_idle_o      (walk_idle),
      .mz_rmt_walk_cw_re_o     (cw_re),
      .mz_rmt_walk_cw_raddr_o  (cw_raddr),
      .mz_rmt_walk_cw_rdata_i  (cw_rdata),
      .mz_rmt_walk_tps_we_o    (tps_we),
      .mz_rmt_walk_tps_waddr_o (tps_waddr),
      .mz_rmt_walk_tps_wdata_o (tps_wdata),
      .mz_rmt_walk_done_o      (walk_done)
  );

  // TRANSPOSER
  wire         tps_re;
  wire [ 63:0] tps_raddr;
  wire [511:0] tps_rdata;
  genvar bank;

  generate
    for (bank = 0; bank < TPS_BANKS; bank = bank + 1) begin : g_bank
      mz_ram_1r1w #(
          .DEPTH(TPS_DEPTH),
          .WIDTH(64)
      ) u_tps (
          .clk  (clk),
          .re   (tps_re),
          .raddr(tps_raddr[bank*8+:8]),
          .rdata(tps_rdata[bank*64+:64]),
          .we   (tps_we[bank]),
          .waddr(tps_waddr[bank*8+:8]),
          .wdata(tps_wdata[bank*64+:64])
      );
    end
  endgenerate

  // INTERLEAVING AND OUTPUT
  wire out_idle;

  mz_rmt_out u_out (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .mz_rmt_out_blk_valid_i     (tps_full_q[rbuf_q]),
      .mz_rmt_out_blk_take_o      (blk_take),
      .mz_rmt_out_blk_release_o   (blk_release),
      .mz_rmt_out_blk_tbuf_i      (rbuf_q),
      .mz_rmt_out_blk_skip_i      (blk_skip_q[rbuf_q]),
      .mz_rmt_out_blk_end_i       (blk_end_q[rbuf_q]),
      .mz_rmt_out_blk_job_i       (blk_job_q[rbuf_q]),
      .mz_rmt_out_blk_first_i     (blk_first_q[rbuf_q]),
      .mz_rmt_out_blk_last_i      (blk_last_q[rbuf_q]),
      .mz_rmt_out_blk_qm_i        (blk_qm_q[rbuf_q]),
      .mz_rmt_out_blk_e_i         (blk_e_q[rbuf_q]),
      .mz_rmt_out_blk_row_bits_i  (blk_row_bits_q[rbuf_q]),
      .mz_rmt_out_blk_row_stride_i(blk_row_stride_q[rbuf_q]),
      .mz_rmt_out_blk_out_addr_i  (blk_out_addr_q[rbuf_q]),
      .mz_rmt_out_blk_bit_offset_i(blk_bit_offset_q[rbuf_q]),
      .mz_rmt_out_blk_num_cb_i    (blk_num_cb_q[rbuf_q]),
      .mz_rmt_out_blk_tb_crc_i    (blk_tb_crc_q[rbuf_q]),
      .mz_rmt_out_blk_in_rd_err_i (blk_in_rd_err_q[rbuf_q]),
      .mz_rmt_out_tps_re_o        (tps_re),
      .mz_rmt_out_tps_raddr_o     (tps_raddr),
      .mz_rmt_out_tps_rdata_i     (tps_rdata),
      .mz_rmt_out_wrreq_valid_o   (mz_rmt_wrreq_valid_o),
      .mz_rmt_out_wrreq_ready_i   (mz_rmt_wrreq_ready_i),
      .mz_rmt_out_wrreq_addr_o    (mz_rmt_wrreq_addr_o),
      .mz_rmt_out_wrreq_beats_o   (mz_rmt_wrreq_beats_o),
      .mz_rmt_out_wrreq_id_o      (mz_rmt_wrreq_id_o),
      .mz_rmt_out_wrreq_tag_o     (mz_rmt_wrreq_tag_o),
      .mz_rmt_out_wrreq_issued_i  (mz_rmt_wrreq_issued_i),
      .mz_rmt_out_wr_valid_o      (mz_rmt_wr_valid_o),
      .mz_rmt_out_wr_ready_i      (mz_rmt_wr_ready_i),
      .mz_rmt_out_wr_data_o       (mz_rmt_wr_data_o),
      .mz_rmt_out_wr_strb_o       (mz_rmt_wr_strb_o),
      .mz_rmt_out_done_valid_o    (mz_rmt_done_valid_o),
      .mz_rmt_out_done_ready_i    (mz_rmt_done_ready_i),
      .mz_rmt_out_done_job_o      (mz_rmt_done_job_o),
      .mz_rmt_out_done_rec_o      (mz_rmt_done_rec_o),
      .mz_rmt_out_idle_o          (out_idle)
  );

  assign mz_rmt_idle_o = (in_state_q == IN_EMPTY) && walk_idle && out_idle && (tps_full_q == 2'd0) &&
      k0_idle;

  wire unused = (|unused_k0_job) || (|mz_enc_cb_cb_i) || (|third_product[16:0]);

endmodule
