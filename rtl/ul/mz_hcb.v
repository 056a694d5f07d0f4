// HARQ combiner: stored-buffer prefetch, saturating combine and posted write-back.
module mz_hcb #(
    parameter HARQ_W = 8,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // RATE RECOVERY: BLOCK START AT THE FIRST BEAT, WALK START
    input  wire                  mz_hcb_pf_valid_i,
    output wire                  mz_hcb_pf_ready_o,
    input  wire [     CBP_W-1:0] mz_hcb_pf_prm_i,
    input  wire                  mz_hcb_walk_valid_i,
    output wire                  mz_hcb_walk_ready_o,
    input  wire [     CBP_W-1:0] mz_hcb_walk_prm_i,
    // RATE RECOVERY: NEW VALUES IN, DECODER VALUES OUT, WALK VERDICT
    input  wire                  mz_hcb_chk_valid_i,
    output wire                  mz_hcb_chk_ready_o,
    input  wire [64*HARQ_W-1:0]  mz_hcb_chk_new_i,
    input  wire [          63:0] mz_hcb_chk_cov_i,
    input  wire [          63:0] mz_hcb_chk_fill_i,
    input  wire [          63:0] mz_hcb_chk_zero_i,
    input  wire [           9:0] mz_hcb_chk_index_i,
    input  wire                  mz_hcb_chk_first_i,
    input  wire                  mz_hcb_chk_last_i,
    input  wire                  mz_hcb_chk_stride_i,
    input  wire                  mz_hcb_chk_stride_last_i,
    input  wire                  mz_hcb_chk_read_i,
    input  wire                  mz_hcb_chk_harq_i,
    input  wire [          12:0] mz_hcb_chk_meta_i,
    output wire                  mz_hcb_dec_valid_o,
    input  wire                  mz_hcb_dec_ready_i,
    output wire [64*HARQ_W-1:0]  mz_hcb_dec_data_o,
    output wire                  mz_hcb_dec_first_o,
    output wire                  mz_hcb_dec_last_o,
    output wire                  mz_hcb_dec_final_o,
    output wire [          12:0] mz_hcb_dec_meta_o,
    output reg                   mz_hcb_verdict_valid_o,
    output reg                   mz_hcb_verdict_redo_o,
    // DMA READ CLIENT 1
    output wire                  mz_hcb_rdreq_valid_o,
    input  wire                  mz_hcb_rdreq_ready_i,
    output wire [          63:0] mz_hcb_rdreq_addr_o,
    output wire [          15:0] mz_hcb_rdreq_beats_o,
    output wire                  mz_hcb_rdreq_first_o,
    output wire [          15:0] mz_hcb_rdreq_area_o,
    input  wire                  mz_hcb_rd_valid_i,
    output wire                  mz_hcb_rd_ready_o,
    input  wire [         511:0] mz_hcb_rd_data_i,
    input  wire                  mz_hcb_rd_err_i,
    input  wire                  mz_hcb_rd_last_i,
    // DMA WRITE CLIENT 0
    output wire                  mz_hcb_wrreq_valid_o,
    input  wire                  mz_hcb_wrreq_ready_i,
    output wire [          63:0] mz_hcb_wrreq_addr_o,
    output wire [          15:0] mz_hcb_wrreq_beats_o,
    output wire [           3:0] mz_hcb_wrreq_id_o,
    output wire [          15:0] mz_hcb_wrreq_tag_o,
    output wire                  mz_hcb_wrreq_last_o,
    output wire                  mz_hcb_wr_valid_o,
    input  wire                  mz_hcb_wr_ready_i,
    output wire [         511:0] mz_hcb_wr_data_o,
    output wire [          63:0] mz_hcb_wr_strb_o,
    input  wire                  mz_hcb_wrrsp_valid_i,
    input  wire [          15:0] mz_hcb_wrrsp_tag_i,
    input  wire                  mz_hcb_wrrsp_err_i,
    // HAZARD ENTRY
    output wire                  mz_hcb_hz_valid_o,
    input  wire                  mz_hcb_hz_ready_i,
    output wire [          63:0] mz_hcb_hz_addr_o,
    output wire [          15:0] mz_hcb_hz_bytes_o,
    output wire [          15:0] mz_hcb_hz_tag_o,
    // WRITE-BACK EVENTS TO THE TRANSPORT-BLOCK MANAGER
    output wire                  mz_hcb_wb_valid_o,
    output wire [           5:0] mz_hcb_wb_job_o,
    output wire [           7:0] mz_hcb_wb_cb_o,
    output wire                  mz_hcb_wb_rd_err_o,
    output wire                  mz_hcb_wb_wr_err_o,
    output wire                  mz_hcb_idle_o
);

  `include "mz_defs.vh"

  localparam signed [9:0] HARQ_MAX = (1 << (HARQ_W - 1)) - 1;

  // PREFETCH
  wire         pf_read = mz_hcb_pf_prm_i[MZ_P_HARQ_EN] && !mz_hcb_pf_prm_i[MZ_P_NEW_DATA];
  wire [ 15:0] pf_ncb = mz_hcb_pf_prm_i[MZ_P_NCB+:16];
  wire         pf_start_ready;
  wire         st_valid;
  wire         st_pop;
  wire [511:0] st_data;
  wire         st_err;
  wire         pf_idle;

  assign mz_hcb_pf_ready_o = !pf_read || pf_start_ready;

  mz_hcb_pf u_pf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_hcb_pf_start_valid_i(mz_hcb_pf_valid_i && pf_read),
      .mz_hcb_pf_start_ready_o(pf_start_ready),
      .mz_hcb_pf_start_addr_i (mz_hcb_pf_prm_i[MZ_P_HARQ_ADDR+:64]),
      .mz_hcb_pf_start_beats_i(pf_ncb[15:6] + {9'd0, |pf_ncb[5:0]}),
      .mz_hcb_pf_rdreq_valid_o(mz_hcb_rdreq_valid_o),
      .mz_hcb_pf_rdreq_ready_i(mz_hcb_rdreq_ready_i),
      .mz_hcb_pf_rdreq_addr_o (mz_hcb_rdreq_addr_o),
      .mz_hcb_pf_rdreq_beats_o(mz_hcb_rdreq_beats_o),
      .mz_hcb_pf_rdreq_first_o(mz_hcb_rdreq_first_o),
      .mz_hcb_pf_rdreq_area_o (mz_hcb_rdreq_area_o),
      .mz_hcb_pf_rd_valid_i   (mz_hcb_rd_valid_i),
      .mz_hcb_pf_rd_ready_o   (mz_hcb_rd_ready_o),
      .mz_hcb_pf_rd_data_i    (mz_hcb_rd_data_i),
      .mz_hcb_pf_rd_err_i     (mz_hcb_rd_err_i),
      .mz_hcb_pf_pop_valid_o  (st_valid),
      .mz_hcb_pf_pop_ready_i  (st_pop),
      .mz_hcb_pf_pop_data_o   (st_data),
      .mz_hcb_pf_pop_err_o    (st_err),
      .mz_hcb_pf_idle_o       (pf_idle)
  );

  // COMBINE
  // A read error zeroes the stored values of the whole block. Chunks combined before the error
  // showed up used real stored values, so the walk is then run again with stored values of zero.
  reg          redo_next_q;  // the next walk repeats this block without stored values
  reg          in_redo_q;
  reg          blk_err_q;
  reg          used_real_q;
  wire         wb_ready;

  wire         need_st = mz_hcb_chk_read_i && mz_hcb_chk_stride_i;
  wire         need_wb = mz_hcb_chk_harq_i && mz_hcb_chk_stride_i;
  wire         dec_free;
  wire         cmb_fire = mz_hcb_chk_valid_i && (!need_st || st_valid) && (!need_wb || wb_ready) &&
      dec_free;
  wire         redo_walk = mz_hcb_chk_first_i ? redo_next_q : in_redo_q;
  wire         err_prior = mz_hcb_chk_first_i ? (redo_next_q && blk_err_q) : blk_err_q;
  wire         used_prior = mz_hcb_chk_first_i ? 1'b0 : used_real_q;
  wire         err_now = err_prior || (need_st && st_err);
  wire         used_now = used_prior || (need_st && !err_now);
  wire         verdict = cmb_fire && mz_hcb_chk_read_i && mz_hcb_chk_stride_last_i;
  wire         redo = err_now && used_prior;
  wire         final_walk = mz_hcb_chk_read_i ? !(mz_hcb_chk_stride_last_i ? redo : redo_next_q) :
      1'b1;

  assign st_pop = cmb_fire && need_st;
  assign mz_hcb_chk_ready_o = cmb_fire;

  wire [64*HARQ_W-1:0] dec_value;
  wire [        511:0] wb_value;
  wire [         127:0] combined_top;

  genvar lane;
  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_lane
      wire signed [       7:0] stored_raw = st_data[lane*8+:8];
      wire signed [       9:0] stored_wide = {{2{stored_raw[7]}}, stored_raw};
      wire signed [       9:0] stored_sat = err_now ? 10'sd0 : (stored_wide > HARQ_MAX) ?
          HARQ_MAX : (stored_wide < -HARQ_MAX) ? -HARQ_MAX : stored_wide;
      wire signed [HARQ_W-1:0] fresh = mz_hcb_chk_new_i[lane*HARQ_W+:HARQ_W];
      wire signed [       9:0] sum = stored_sat + {{(10 - HARQ_W) {fresh[HARQ_W-1]}}, fresh};
      wire signed [       9:0] sum_sat = (sum > HARQ_MAX) ? HARQ_MAX :
          (sum < -HARQ_MAX) ? -HARQ_MAX : sum;
      wire signed [       9:0] combined = !mz_hcb_chk_read_i ?
          {{(10 - HARQ_W) {fresh[HARQ_W-1]}}, fresh} : mz_hcb_chk_cov_i[lane] ? sum_sat :
          stored_sat;
      wire blank = mz_hcb_chk_fill_i[lane] || mz_hcb_chk_zero_i[lane];

      assign dec_value[lane*HARQ_W+:HARQ_W] = mz_hcb_chk_fill_i[lane] ? HARQ_MAX[HARQ_W-1:0] :
          mz_hcb_chk_zero_i[lane] ? {HARQ_W{1'b0}} : combined[HARQ_W-1:0];
      assign wb_value[lane*8+:8] = blank ? 8'd0 : combined[7:0];
      assign combined_top[lane*2+:2] = combined[9:8];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redo_next_q            <= 1'b0;
      in_redo_q              <= 1'b0;
      blk_err_q              <= 1'b0;
      used_real_q            <= 1'b0;
      mz_hcb_verdict_valid_o <= 1'b0;
      mz_hcb_verdict_redo_o  <= 1'b0;
    end else begin
      mz_hcb_verdict_valid_o <= verdict;
      if (cmb_fire) begin
        blk_err_q   <= err_now;
        used_real_q <= used_now;
        in_redo_q   <= redo_walk;
        if (mz_hcb_chk_first_i) begin
          redo_next_q <= 1'b0;
        end
        if (verdict) begin
          redo_next_q           <= redo;
          mz_hcb_verdict_redo_o <= redo;
        end
      end
    end
  end

  // DECODER VALUES
  // A two-entry FIFO with a registered ready keeps the placement logic of the packer out of the
  // combine and FIFO pop paths.
  localparam DEC_W = 64 * HARQ_W + 16;

  wire [DEC_W-1:0] dec_word;
  wire [      1:0] dec_count;

  mz_fifo #(
      .DEPTH(2),
      .WIDTH(DEC_W)
  ) u_dec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmb_fire),
      .push_ready(dec_free),
      .push_data ({mz_hcb_chk_meta_i, final_walk, mz_hcb_chk_last_i, mz_hcb_chk_first_i,
                   dec_value}),
      .pop_valid (mz_hcb_dec_valid_o),
      .pop_ready (mz_hcb_dec_ready_i),
      .pop_data  (dec_word),
      .count     (dec_count)
  );

  assign mz_hcb_dec_data_o  = dec_word[64*HARQ_W-1:0];
  assign mz_hcb_dec_first_o = dec_word[64*HARQ_W];
  assign mz_hcb_dec_last_o  = dec_word[64*HARQ_W+1];
  assign mz_hcb_dec_final_o = dec_word[64*HARQ_W+2];
  assign mz_hcb_dec_meta_o  = dec_word[64*HARQ_W+3+:13];

  // WRITE-BACK
  wire [15:0] walk_ncb = mz_hcb_walk_prm_i[MZ_P_NCB+:16];
  wire [15:0] walk_stride = {walk_ncb[15:6] + {9'd0, |walk_ncb[5:0]}, 6'd0};
  wire        wb_idle;

  mz_hcb_wb u_wb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_hcb_wb_open_valid_i  (mz_hcb_walk_valid_i),
      .mz_hcb_wb_open_ready_o  (mz_hcb_walk_ready_o),
      .mz_hcb_wb_open_harq_i   (mz_hcb_walk_prm_i[MZ_P_HARQ_EN]),
      .mz_hcb_wb_open_keep_i   (mz_hcb_walk_prm_i[MZ_P_HARQ_KEEP]),
      .mz_hcb_wb_open_addr_i   (mz_hcb_walk_prm_i[MZ_P_HARQ_ADDR+:64]),
      .mz_hcb_wb_open_bytes_i  (walk_stride),
      .mz_hcb_wb_open_job_i    (mz_hcb_walk_prm_i[MZ_P_JOB+:6]),
      .mz_hcb_wb_open_cb_i     (mz_hcb_walk_prm_i[MZ_P_CB+:8]),
      .mz_hcb_wb_beat_valid_i  (mz_hcb_chk_valid_i && need_wb && (!need_st || st_valid) &&
                                dec_free),
      .mz_hcb_wb_beat_ready_o  (wb_ready),
      .mz_hcb_wb_beat_data_i   (wb_value),
      .mz_hcb_wb_beat_first_i  (mz_hcb_chk_first_i),
      .mz_hcb_wb_beat_close_i  (mz_hcb_chk_stride_last_i),
      .mz_hcb_wb_beat_final_i  (final_walk),
      .mz_hcb_wb_beat_rd_err_i (err_now),
      .mz_hcb_wb_wrreq_valid_o (mz_hcb_wrreq_valid_o),
      .mz_hcb_wb_wrreq_ready_i (mz_hcb_wrreq_ready_i),
      .mz_hcb_wb_wrreq_addr_o  (mz_hcb_wrreq_addr_o),
      .mz_hcb_wb_wrreq_beats_o (mz_hcb_wrreq_beats_o),
      .mz_hcb_wb_wrreq_tag_o   (mz_hcb_wrreq_tag_o),
      .mz_hcb_wb_wrreq_last_o  (mz_hcb_wrreq_last_o),
      .mz_hcb_wb_wr_valid_o    (mz_hcb_wr_valid_o),
      .mz_hcb_wb_wr_ready_i    (mz_hcb_wr_ready_i),
      .mz_hcb_wb_wr_data_o     (mz_hcb_wr_data_o),
      .mz_hcb_wb_wrrsp_valid_i (mz_hcb_wrrsp_valid_i),
      .mz_hcb_wb_wrrsp_tag_i   (mz_hcb_wrrsp_tag_i),
      .mz_hcb_wb_wrrsp_err_i   (mz_hcb_wrrsp_err_i),
      .mz_hcb_wb_hz_valid_o    (mz_hcb_hz_valid_o),
      .mz_hcb_wb_hz_ready_i    (mz_hcb_hz_ready_i),
      .mz_hcb_wb_hz_addr_o     (mz_hcb_hz_addr_o),
      .mz_hcb_wb_hz_bytes_o    (mz_hcb_hz_bytes_o),
      .mz_hcb_wb_hz_tag_o      (mz_hcb_hz_tag_o),
      .mz_hcb_wb_event_valid_o (mz_hcb_wb_valid_o),
      .mz_hcb_wb_event_job_o   (mz_hcb_wb_job_o),
      .mz_hcb_wb_event_cb_o    (mz_hcb_wb_cb_o),
      .mz_hcb_wb_event_rd_err_o(mz_hcb_wb_rd_err_o),
      .mz_hcb_wb_event_wr_err_o(mz_hcb_wb_wr_err_o),
      .mz_hcb_wb_idle_o        (wb_idle)
  );

  assign mz_hcb_wrreq_id_o = MZ_WID_HARQ;
  assign mz_hcb_wr_strb_o = {64{1'b1}};
  assign mz_hcb_idle_o = pf_idle && wb_idle && (dec_count == 2'd0);

  wire unused = mz_hcb_rd_last_i | (|combined_top) | (|mz_hcb_chk_index_i);

endmodule
