// Rate recovery: de-interleave, receive buffer, k-order walk and column packing.
module mz_rrc #(
    parameter LANES = 384,
    parameter LLR_W = 8,
    parameter HARQ_W = 8,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // BEATS FROM THE DISPATCHER
    input  wire                    mz_rrc_rx_valid_i,
    output wire                    mz_rrc_rx_ready_o,
    input  wire [           511:0] mz_rrc_rx_data_i,
    input  wire                    mz_rrc_rx_last_i,
    input  wire [       CBP_W-1:0] mz_rrc_rx_prm_i,   // valid with the first beat
    input  wire [             2:0] mz_rrc_rx_buf_i,   // valid with the first beat
    // POOL BUFFER
    output wire                    mz_rrc_ib_wr_en_o,
    output wire [             2:0] mz_rrc_ib_wr_buf_o,
    output wire [             8:0] mz_rrc_ib_wr_addr_o,
    output wire [LANES*HARQ_W-1:0] mz_rrc_ib_wr_data_o,
    output wire                    mz_rrc_cb_done_valid_o,
    output wire [             2:0] mz_rrc_cb_done_buf_o,
    // HARQ COMBINER: BLOCK START AT THE FIRST BEAT, WALK START
    output wire                    mz_rrc_pf_valid_o,
    input  wire                    mz_rrc_pf_ready_i,
    output wire [       CBP_W-1:0] mz_rrc_pf_prm_o,
    output wire                    mz_rrc_walk_valid_o,
    input  wire                    mz_rrc_walk_ready_i,
    output wire [       CBP_W-1:0] mz_rrc_walk_prm_o,
    // HARQ COMBINER: NEW VALUES OUT, DECODER VALUES BACK, WALK VERDICT
    output wire                    mz_rrc_chk_valid_o,
    input  wire                    mz_rrc_chk_ready_i,
    output wire [  64*HARQ_W-1:0]  mz_rrc_chk_new_o,
    output wire [            63:0] mz_rrc_chk_cov_o,
    output wire [            63:0] mz_rrc_chk_fill_o,
    output wire [            63:0] mz_rrc_chk_zero_o,
    output wire [             9:0] mz_rrc_chk_index_o,
    output wire                    mz_rrc_chk_first_o,
    output wire                    mz_rrc_chk_last_o,
    output wire                    mz_rrc_chk_stride_o,
    output wire                    mz_rrc_chk_stride_last_o,
    output wire                    mz_rrc_chk_read_o,    // combine with stored values
    output wire                    mz_rrc_chk_harq_o,    // write back
    output wire [            12:0] mz_rrc_chk_meta_o,
    input  wire                    mz_rrc_dec_valid_i,
    output wire                    mz_rrc_dec_ready_o,
    input  wire [  64*HARQ_W-1:0]  mz_rrc_dec_data_i,
    input  wire                    mz_rrc_dec_first_i,
    input  wire                    mz_rrc_dec_last_i,
    input  wire                    mz_rrc_dec_final_i,
    input  wire [            12:0] mz_rrc_dec_meta_i,
    input  wire                    mz_rrc_verdict_valid_i,
    input  wire                    mz_rrc_verdict_redo_i,
    output wire                    mz_rrc_idle_o
);

  `include "mz_defs.vh"

  localparam META_W = 15;  // read, harq, bg, zc, buffer
  localparam CHUNK_DEPTH = 8;
  localparam CHUNK_W = 64 * HARQ_W + 3 * 64 + 10 + 4 + META_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PF = 3'd1;
  localparam [2:0] ST_RECV = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_WSTART = 3'd4;
  localparam [2:0] ST_WALK = 3'd5;
  localparam [2:0] ST_VERDICT = 3'd6;
  localparam [2:0] ST_REDO = 3'd7;

  reg  [      2:0] state_q;
  reg  [CBP_W-1:0] prm_q;
  reg  [      2:0] buf_q;
  reg              redo_q;
  reg              verdict_q;  // the combiner has ruled on the current walk
  reg              verdict_redo_q;
  reg  [     15:0] row_len_q;

  wire             tps_ready;
  wire             tps_done;
  wire             tps_idle;
  wire             walk_done;
  wire             walk_idle;

  wire [     15:0] prm_e = prm_q[MZ_P_E+:16];
  wire [      3:0] prm_qm = prm_q[MZ_P_QM+:4];
  wire             prm_harq = prm_q[MZ_P_HARQ_EN];
  wire             prm_new = prm_q[MZ_P_NEW_DATA];
  wire             read_mode = prm_harq && !prm_new;

  wire             rx_fire = mz_rrc_rx_valid_i && mz_rrc_rx_ready_o;
  wire             walk_fire = mz_rrc_walk_valid_o && mz_rrc_walk_ready_i;
  wire             redo_start = (state_q == ST_REDO) && walk_idle;
  wire             walk_start = walk_fire || redo_start;

  // BLOCK SEQUENCE
  // The receive buffer is single, so the next block's first beat waits until the walk has read
  // it, and for a combined block until the combiner has ruled out a restart.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      redo_q  <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (mz_rrc_rx_valid_i) begin
            state_q <= ST_PF;
          end
        end
        ST_PF: begin
          if (mz_rrc_pf_ready_i) begin
            state_q <= ST_RECV;
          end
        end
        ST_RECV: begin
          if (rx_fire && mz_rrc_rx_last_i) begin
            state_q <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          if (tps_done) begin
            state_q <= ST_WSTART;
          end
        end
        ST_WSTART: begin
          if (walk_fire) begin
            state_q <= ST_WALK;
            redo_q  <= 1'b0;
          end
        end
        ST_WALK: begin
          if (walk_done) begin
            state_q <= (read_mode && !redo_q) ? ST_VERDICT : ST_IDLE;
          end
        end
        ST_VERDICT: begin
          if (verdict_q) begin
            state_q <= verdict_redo_q ? ST_REDO : ST_IDLE;
          end
        end
        default: begin
          if (walk_idle) begin
            state_q <= ST_WALK;
            redo_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  // The ruling comes with the last chunk inside the stride, which can be before the walk ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q      <= 1'b0;
      verdict_redo_q <= 1'b0;
    end else if (walk_start) begin
      verdict_q <= 1'b0;
    end else if (mz_rrc_verdict_valid_i) begin
      verdict_q      <= 1'b1;
      verdict_redo_q <= mz_rrc_verdict_redo_i;
    end
  end

  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && mz_rrc_rx_valid_i) begin
      prm_q <= mz_rrc_rx_prm_i;
      buf_q <= mz_rrc_rx_buf_i;
    end
  end

  // ROW LENGTH E / Qm
  // Qm 6 divides E/2 by 3 as (x * 43691) >> 17, exact for x below 2^16.
  wire [31:0] third = {17'd0, prm_e[15:1]} * 32'd43691;

  always @(posedge clk) begin
    if (state_q == ST_PF) begin
      case (prm_qm)
        4'd2:    row_len_q <= {1'b0, prm_e[15:1]};
        4'd4:    row_len_q <= {2'b0, prm_e[15:2]};
        4'd6:    row_len_q <= {1'b0, third[31:17]};
        4'd8:    row_len_q <= {3'b0, prm_e[15:3]};
        default: row_len_q <= prm_e;
      endcase
    end
  end

  assign mz_rrc_rx_ready_o = (state_q == ST_RECV) && tps_ready;
  assign mz_rrc_pf_valid_o = (state_q == ST_PF);
  assign mz_rrc_pf_prm_o = prm_q;
  assign mz_rrc_walk_valid_o = (state_q == ST_WSTART) && walk_idle;
  assign mz_rrc_walk_prm_o = prm_q;

  // TRANSPOSER
  wire         tps_wr_valid;
  wire [ 14:0] tps_wr_start;
  wire [ 63:0] tps_wr_mask;
  wire [511:0] tps_wr_data;

  mz_rrc_tps #(
      .LLR_W(LLR_W)
  ) u_tps (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_rrc_tps_beat_valid_i(mz_rrc_rx_valid_i && (state_q == ST_RECV)),
      .mz_rrc_tps_beat_ready_o(tps_ready),
      .mz_rrc_tps_beat_data_i (mz_rrc_rx_data_i),
      .mz_rrc_tps_beat_last_i (mz_rrc_rx_last_i),
      .mz_rrc_tps_qm_i        (prm_qm),
      .mz_rrc_tps_row_len_i   (row_len_q),
      .mz_rrc_tps_wr_valid_o  (tps_wr_valid),
      .mz_rrc_tps_wr_start_o  (tps_wr_start),
      .mz_rrc_tps_wr_mask_o   (tps_wr_mask),
      .mz_rrc_tps_wr_data_o   (tps_wr_data),
      .mz_rrc_tps_done_o      (tps_done),
      .mz_rrc_tps_idle_o      (tps_idle)
  );

  // WALK
  wire                 walk_rd_en;
  wire [         14:0] walk_rd_start;
  wire [        511:0] rxb_rdata;
  wire                 chunk_push;
  wire [64*HARQ_W-1:0] chunk_new;
  wire [         63:0] chunk_cov;
  wire [         63:0] chunk_fill;
  wire [         63:0] chunk_zero;
  wire [          9:0] chunk_index;
  wire                 chunk_first;
  wire                 chunk_last;
  wire                 chunk_stride;
  wire                 chunk_stride_last;
  wire [   META_W-1:0] chunk_meta;
  wire                 chunk_pop;
  wire [   META_W-1:0] walk_meta = {read_mode && !redo_start, prm_harq, prm_q[MZ_P_BG],
                                    prm_q[MZ_P_ZC+:9], buf_q};

  mz_rrc_walk #(
      .HARQ_W (HARQ_W),
      .META_W (META_W),
      .CREDITS(CHUNK_DEPTH)
  ) u_walk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_rrc_walk_start_i     (walk_start),
      .mz_rrc_walk_e_i         (prm_e),
      .mz_rrc_walk_k0_i        (prm_q[MZ_P_K0+:16]),
      .mz_rrc_walk_ncb_i       (prm_q[MZ_P_NCB+:16]),
      .mz_rrc_walk_kp_i        (prm_q[MZ_P_KP+:16]),
      .mz_rrc_walk_k_i         (prm_q[MZ_P_K+:16]),
      .mz_rrc_walk_zc_i        (prm_q[MZ_P_ZC+:9]),
      .mz_rrc_walk_bg_i        (prm_q[MZ_P_BG]),
      .mz_rrc_walk_meta_i      (walk_meta),
      .mz_rrc_walk_done_o      (walk_done),
      .mz_rrc_walk_idle_o      (walk_idle),
      .mz_rrc_walk_rd_en_o     (walk_rd_en),
      .mz_rrc_walk_rd_start_o  (walk_rd_start),
      .mz_rrc_walk_rd_data_i   (rxb_rdata),
      .mz_rrc_walk_chk_valid_o (chunk_push),
      .mz_rrc_walk_chk_new_o   (chunk_new),
      .mz_rrc_walk_chk_cov_o   (chunk_cov),
      .mz_rrc_walk_chk_fill_o  (chunk_fill),
      .mz_rrc_walk_chk_zero_o  (chunk_zero),
      .mz_rrc_walk_chk_index_o (chunk_index),
      .mz_rrc_walk_chk_first_o (chunk_first),
      .mz_rrc_walk_chk_last_o  (chunk_last),
      .mz_rrc_walk_chk_stride_o(chunk_stride),
      .mz_rrc_walk_chk_stride_last_o(chunk_stride_last),
      .mz_rrc_walk_chk_meta_o  (chunk_meta),
      .mz_rrc_walk_chk_pop_i   (chunk_pop)
  );

  // RECEIVE BUFFER
  // Runs are written only while no walk reads.
  mz_lane_buf u_rxb (
      .clk                   (clk),
      .mz_lane_buf_wr_en_i   (tps_wr_valid),
      .mz_lane_buf_wr_start_i(tps_wr_start),
      .mz_lane_buf_wr_mask_i (tps_wr_mask),
      .mz_lane_buf_wr_data_i (tps_wr_data),
      .mz_lane_buf_rd_en_i   (walk_rd_en),
      .mz_lane_buf_rd_start_i(walk_rd_start),
      .mz_lane_buf_rd_data_o (rxb_rdata)
  );

  // CHUNK FIFO
  wire [CHUNK_W-1:0] chunk_pop_data;
  wire               chunk_push_ready;
  wire               chunk_pop_valid;
  wire [        3:0] chunk_count;

  mz_fifo #(
      .DEPTH(CHUNK_DEPTH),
      .WIDTH(CHUNK_W)
  ) u_chunks (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(chunk_push),
      .push_ready(chunk_push_ready),
      .push_data ({chunk_meta, chunk_stride_last, chunk_stride, chunk_last, chunk_first, chunk_index, chunk_zero,
                   chunk_fill, chunk_cov, chunk_new}),
      .pop_valid (chunk_pop_valid),
      .pop_ready (mz_rrc_chk_ready_i),
      .pop_data  (chunk_pop_data),
      .count     (chunk_count)
  );

  assign chunk_pop = chunk_pop_valid && mz_rrc_chk_ready_i;

  localparam NEW_LO = 0;
  localparam COV_LO = 64 * HARQ_W;
  localparam FILL_LO = COV_LO + 64;
  localparam ZERO_LO = FILL_LO + 64;
  localparam INDEX_LO = ZERO_LO + 64;
  localparam FIRST_BIT = INDEX_LO + 10;
  localparam LAST_BIT = FIRST_BIT + 1;
  localparam STRIDE_BIT = LAST_BIT + 1;
  localparam STRIDE_LAST_BIT = STRIDE_BIT + 1;
  localparam META_LO = STRIDE_LAST_BIT + 1;

  assign mz_rrc_chk_valid_o = chunk_pop_valid;
  assign mz_rrc_chk_new_o = chunk_pop_data[NEW_LO+:64*HARQ_W];
  assign mz_rrc_chk_cov_o = chunk_pop_data[COV_LO+:64];
  assign mz_rrc_chk_fill_o = chunk_pop_data[FILL_LO+:64];
  assign mz_rrc_chk_zero_o = chunk_pop_data[ZERO_LO+:64];
  assign mz_rrc_chk_index_o = chunk_pop_data[INDEX_LO+:10];
  assign mz_rrc_chk_first_o = chunk_pop_data[FIRST_BIT];
  assign mz_rrc_chk_last_o = chunk_pop_data[LAST_BIT];
  assign mz_rrc_chk_stride_o = chunk_pop_data[STRIDE_BIT];
  assign mz_rrc_chk_stride_last_o = chunk_pop_data[STRIDE_LAST_BIT];
  assign mz_rrc_chk_meta_o = chunk_pop_data[META_LO+:13];
  assign mz_rrc_chk_harq_o = chunk_pop_data[META_LO+13];
  assign mz_rrc_chk_read_o = chunk_pop_data[META_LO+14];

  // COLUMN PACKING
  wire pack_idle;

  mz_rrc_pack #(
      .LANES (LANES),
      .HARQ_W(HARQ_W)
  ) u_pack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_rrc_pack_in_valid_i  (mz_rrc_dec_valid_i),
      .mz_rrc_pack_in_ready_o  (mz_rrc_dec_ready_o),
      .mz_rrc_pack_in_data_i   (mz_rrc_dec_data_i),
      .mz_rrc_pack_in_first_i  (mz_rrc_dec_first_i),
      .mz_rrc_pack_in_last_i   (mz_rrc_dec_last_i),
      .mz_rrc_pack_in_final_i  (mz_rrc_dec_final_i),
      .mz_rrc_pack_in_buf_i    (mz_rrc_dec_meta_i[2:0]),
      .mz_rrc_pack_in_zc_i     (mz_rrc_dec_meta_i[11:3]),
      .mz_rrc_pack_in_bg_i     (mz_rrc_dec_meta_i[12]),
      .mz_rrc_pack_wr_en_o     (mz_rrc_ib_wr_en_o),
      .mz_rrc_pack_wr_buf_o    (mz_rrc_ib_wr_buf_o),
      .mz_rrc_pack_wr_addr_o   (mz_rrc_ib_wr_addr_o),
      .mz_rrc_pack_wr_data_o   (mz_rrc_ib_wr_data_o),
      .mz_rrc_pack_done_valid_o(mz_rrc_cb_done_valid_o),
      .mz_rrc_pack_done_buf_o  (mz_rrc_cb_done_buf_o),
      .mz_rrc_pack_idle_o      (pack_idle)
  );

  assign mz_rrc_idle_o = (state_q == ST_IDLE) && tps_idle && walk_idle && pack_idle &&
      (chunk_count == 4'd0);

  wire unused = chunk_push_ready | (|third[16:0]);

endmodule
