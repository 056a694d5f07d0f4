// Formal harness of HARQ read ordering: the rate-recovery block sequence, mz_hcb and mz_dma_hz.
module mz_harq_order_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         rx_valid,
    input wire         rx_last,
    input wire [399:0] rx_prm,
    input wire [  2:0] rx_buf,
    input wire         rdreq_ready,
    input wire         rd_valid,
    input wire         rd_err,
    input wire         rd_last,
    input wire         wrreq_ready,
    input wire         wr_ready,
    input wire         wrrsp_valid,
    input wire [ 15:0] wrrsp_tag,
    input wire         wrrsp_err,
    input wire         close_valid,
    input wire [ 15:0] close_tag
);

`include "mz_defs.vh"

  localparam CBP_W = MZ_CBP_W;
  localparam HARQ_W = 8;
  localparam LANES = 64;
  localparam ENTRIES = 3;
  localparam BEAT_W = 58;
  localparam [15:0] NCB_MAX = 16'd25344;  // 66 Zc at Zc 384

  // RATE RECOVERY
  // Only the block sequence matters here. The proof script cuts the transposer, the walk, the
  // packer and the receive buffer, so their outputs (walk and transposer done, chunks) are free.
  wire                    rx_ready;
  wire                    ib_wr_en;
  wire [             2:0] ib_wr_buf;
  wire [             8:0] ib_wr_addr;
  wire [LANES*HARQ_W-1:0] ib_wr_data;
  wire                    cb_done_valid;
  wire [             2:0] cb_done_buf;
  wire                    pf_valid;
  wire                    pf_ready;
  wire [       CBP_W-1:0] pf_prm;
  wire                    walk_valid;
  wire                    walk_ready;
  wire [       CBP_W-1:0] walk_prm;
  wire                    chk_valid;
  wire                    chk_ready;
  wire [  64*HARQ_W-1:0]  chk_new;
  wire [            63:0] chk_cov;
  wire [            63:0] chk_fill;
  wire [            63:0] chk_zero;
  wire [             9:0] chk_index;
  wire                    chk_first;
  wire                    chk_last;
  wire                    chk_stride;
  wire                    chk_stride_last;
  wire                    chk_read;
  wire                    chk_harq;
  wire [            12:0] chk_meta;
  wire                    dec_valid;
  wire                    dec_ready;
  wire [  64*HARQ_W-1:0]  dec_data;
  wire                    dec_first;
  wire                    dec_last;
  wire                    dec_final;
  wire [            12:0] dec_meta;
  wire                    verdict_valid;
  wire                    verdict_redo;
  wire                    rrc_idle;

  mz_rrc #(
      .LANES (LANES),
      .LLR_W (8),
      .HARQ_W(HARQ_W),
      .CBP_W (CBP_W)
  ) u_rrc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_rrc_rx_valid_i       (rx_valid),
      .mz_rrc_rx_ready_o       (rx_ready),
      .mz_rrc_rx_data_i        (512'd0),
      .mz_rrc_rx_last_i        (rx_last),
      .mz_rrc_rx_prm_i         (rx_prm),
      .mz_rrc_rx_buf_i         (rx_buf),
      .mz_rrc_ib_wr_en_o       (ib_wr_en),
      .mz_rrc_ib_wr_buf_o      (ib_wr_buf),
      .mz_rrc_ib_wr_addr_o     (ib_wr_addr),
      .mz_rrc_ib_wr_data_o     (ib_wr_data),
      .mz_rrc_cb_done_valid_o  (cb_done_valid),
      .mz_rrc_cb_done_buf_o    (cb_done_buf),
      .mz_rrc_pf_valid_o       (pf_valid),
      .mz_rrc_pf_ready_i       (pf_ready),
      .mz_rrc_pf_prm_o         (pf_prm),
      .mz_rrc_walk_valid_o     (walk_valid),
      .mz_rrc_walk_ready_i     (walk_ready),
      .mz_rrc_walk_prm_o       (walk_prm),
      .mz_rrc_chk_valid_o      (chk_valid),
      .mz_rrc_chk_ready_i      (chk_ready),
      .mz_rrc_chk_new_o        (chk_new),
      .mz_rrc_chk_cov_o        (chk_cov),
      .mz_rrc_chk_fill_o       (chk_fill),
      .mz_rrc_chk_zero_o       (chk_zero),
      .mz_rrc_chk_index_o      (chk_index),
      .mz_rrc_chk_first_o      (chk_first),
      .mz_rrc_chk_last_o       (chk_last),
      .mz_rrc_chk_stride_o     (chk_stride),
      .mz_rrc_chk_stride_last_o(chk_stride_last),
      .mz_rrc_chk_read_o       (chk_read),
      .mz_rrc_chk_harq_o       (chk_harq),
      .mz_rrc_chk_meta_o       (chk_meta),
      .mz_rrc_dec_valid_i      (dec_valid),
      .mz_rrc_dec_ready_o      (dec_ready),
      .mz_rrc_dec_data_i       (dec_data),
      .mz_rrc_dec_first_i      (dec_first),
      .mz_rrc_dec_last_i       (dec_last),
      .mz_rrc_dec_final_i      (dec_final),
      .mz_rrc_dec_meta_i       (dec_meta),
      .mz_rrc_verdict_valid_i  (verdict_valid),
      .mz_rrc_verdict_redo_i   (verdict_redo),
      .mz_rrc_idle_o           (rrc_idle)
  );

  // HARQ COMBINER
  wire         rdreq_valid;
  wire [ 63:0] rdreq_addr;
  wire [ 15:0] rdreq_beats;
  wire         rdreq_first;
  wire [ 15:0] rdreq_area;
  wire         rd_ready;
  wire         wrreq_valid;
  wire [ 63:0] wrreq_addr;
  wire [ 15:0] wrreq_beats;
  wire [  3:0] wrreq_id;
  wire [ 15:0] wrreq_tag;
  wire         wrreq_last;
  wire         wr_valid;
  wire [511:0] wr_data;
  wire [ 63:0] wr_strb;
  wire         hz_valid;
  wire         hz_ready;
  wire [ 63:0] hz_addr;
  wire [ 15:0] hz_bytes;
  wire [ 15:0] hz_tag;
  wire         wb_valid;
  wire [  5:0] wb_job;
  wire [  7:0] wb_cb;
  wire         wb_rd_err;
  wire         wb_wr_err;
  wire         hcb_idle;

  mz_hcb #(
      .HARQ_W(HARQ_W),
      .CBP_W (CBP_W)
  ) u_hcb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_hcb_pf_valid_i       (pf_valid),
      .mz_hcb_pf_ready_o       (pf_ready),
      .mz_hcb_pf_prm_i         (pf_prm),
      .mz_hcb_walk_valid_i     (walk_valid),
      .mz_hcb_walk_ready_o     (walk_ready),
      .mz_hcb_walk_prm_i       (walk_prm),
      .mz_hcb_chk_valid_i      (chk_valid),
      .mz_hcb_chk_ready_o      (chk_ready),
      .mz_hcb_chk_new_i        (chk_new),
      .mz_hcb_chk_cov_i        (chk_cov),
      .mz_hcb_chk_fill_i       (chk_fill),
      .mz_hcb_chk_zero_i       (chk_zero),
      .mz_hcb_chk_index_i      (chk_index),
      .mz_hcb_chk_first_i      (chk_first),
      .mz_hcb_chk_last_i       (chk_last),
      .mz_hcb_chk_stride_i     (chk_stride),
      .mz_hcb_chk_stride_last_i(chk_stride_last),
      .mz_hcb_chk_read_i       (chk_read),
      .mz_hcb_chk_harq_i       (chk_harq),
      .mz_hcb_chk_meta_i       (chk_meta),
      .mz_hcb_dec_valid_o      (dec_valid),
      .mz_hcb_dec_ready_i      (dec_ready),
      .mz_hcb_dec_data_o       (dec_data),
      .mz_hcb_dec_first_o      (dec_first),
      .mz_hcb_dec_last_o       (dec_last),
      .mz_hcb_dec_final_o      (dec_final),
      .mz_hcb_dec_meta_o       (dec_meta),
      .mz_hcb_verdict_valid_o  (verdict_valid),
      .mz_hcb_verdict_redo_o   (verdict_redo),
      .mz_hcb_rdreq_valid_o    (rdreq_valid),
      .mz_hcb_rdreq_ready_i    (rdreq_ready),
      .mz_hcb_rdreq_addr_o     (rdreq_addr),
      .mz_hcb_rdreq_beats_o    (rdreq_beats),
      .mz_hcb_rdreq_first_o    (rdreq_first),
      .mz_hcb_rdreq_area_o     (rdreq_area),
      .mz_hcb_rd_valid_i       (rd_valid),
      .mz_hcb_rd_ready_o       (rd_ready),
      .mz_hcb_rd_data_i        (512'd0),
      .mz_hcb_rd_err_i         (rd_err),
      .mz_hcb_rd_last_i        (rd_last),
      .mz_hcb_wrreq_valid_o    (wrreq_valid),
      .mz_hcb_wrreq_ready_i    (wrreq_ready),
      .mz_hcb_wrreq_addr_o     (wrreq_addr),
      .mz_hcb_wrreq_beats_o    (wrreq_beats),
      .mz_hcb_wrreq_id_o       (wrreq_id),
      .mz_hcb_wrreq_tag_o      (wrreq_tag),
      .mz_hcb_wrreq_last_o     (wrreq_last),
      .mz_hcb_wr_valid_o       (wr_valid),
      .mz_hcb_wr_ready_i       (wr_ready),
      .mz_hcb_wr_data_o        (wr_data),
      .mz_hcb_wr_strb_o        (wr_strb),
      .mz_hcb_wrrsp_valid_i    (wrrsp_valid),
      .mz_hcb_wrrsp_tag_i      (wrrsp_tag),
      .mz_hcb_wrrsp_err_i      (wrrsp_err),
      .mz_hcb_hz_valid_o       (hz_valid),
      .mz_hcb_hz_ready_i       (hz_ready),
      .mz_hcb_hz_addr_o        (hz_addr),
      .mz_hcb_hz_bytes_o       (hz_bytes),
      .mz_hcb_hz_tag_o         (hz_tag),
      .mz_hcb_wb_valid_o       (wb_valid),
      .mz_hcb_wb_job_o         (wb_job),
      .mz_hcb_wb_cb_o          (wb_cb),
      .mz_hcb_wb_rd_err_o      (wb_rd_err),
      .mz_hcb_wb_wr_err_o      (wb_wr_err),
      .mz_hcb_idle_o           (hcb_idle)
  );

  // HAZARD TRACKER
  wire [       ENTRIES-1:0] hz_open;
  wire [ENTRIES*BEAT_W-1:0] hz_base;
  wire [ENTRIES*BEAT_W-1:0] hz_end;
  wire [       ENTRIES-1:0] hz_close;
  wire                      hz_idle;

  mz_dma_hz #(
      .ENTRIES(ENTRIES),
      .BEAT_W (BEAT_W)
  ) u_hz (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_hz_valid_i      (hz_valid),
      .mz_dma_hz_ready_o      (hz_ready),
      .mz_dma_hz_addr_i       (hz_addr),
      .mz_dma_hz_bytes_i      (hz_bytes),
      .mz_dma_hz_tag_i        (hz_tag),
      .mz_dma_hz_close_valid_i(close_valid),
      .mz_dma_hz_close_tag_i  (close_tag),
      .mz_dma_hz_open_o       (hz_open),
      .mz_dma_hz_base_o       (hz_base),
      .mz_dma_hz_end_o        (hz_end),
      .mz_dma_hz_close_o      (hz_close),
      .mz_dma_hz_idle_o       (hz_idle)
  );

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  wire        pf_fire = pf_valid && pf_ready;
  wire        first_fire = rdreq_valid && rdreq_ready && rdreq_first;
  wire [15:0] pf_tag = {2'b00, pf_prm[MZ_P_JOB+:6], pf_prm[MZ_P_CB+:8]};
  wire        pf_harq = pf_prm[MZ_P_HARQ_EN];
  wire        pf_prefetch = pf_harq && !pf_prm[MZ_P_NEW_DATA] && (pf_prm[MZ_P_NCB+:16] != 16'd0);
  wire        pf_writes = pf_harq && !pf_prm[MZ_P_HARQ_KEEP];  // a kept block writes nothing back

  // TRACKED BLOCK
  // One HARQ block, chosen by its tag, which no other block in the trace uses.
  (* anyconst *) reg [15:0] track_tag;
  reg       track_seen_q;
  reg       track_harq_q;
  reg       track_walked_q;
  reg       track_last_q;  // its last write request is taken
  reg       track_closed_q;
  reg [1:0] owed_q;  // blocks past the prefetch handshake without a first request taken
  reg [1:0] track_ahead_q;  // of those, the tracked block and the blocks before it

  wire walk_fire = walk_valid && walk_ready;
  wire [15:0] walk_tag = {2'b00, walk_prm[MZ_P_JOB+:6], walk_prm[MZ_P_CB+:8]};

  always @(*) begin
    assume(track_tag[15:14] == 2'b00);
    if (pf_fire && pf_tag == track_tag) begin
      assume(!track_seen_q);
    end
    if (pf_valid) begin
      assume(pf_prm[MZ_P_NCB+:16] <= NCB_MAX);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_seen_q   <= 1'b0;
      track_harq_q   <= 1'b0;
      track_walked_q <= 1'b0;
      track_last_q   <= 1'b0;
      track_closed_q <= 1'b0;
      owed_q         <= 2'd0;
      track_ahead_q  <= 2'd0;
    end else begin
      owed_q <= owed_q + {1'b0, pf_fire && pf_prefetch} - {1'b0, first_fire};
      if (pf_fire && pf_tag == track_tag) begin
        track_seen_q  <= 1'b1;
        track_harq_q  <= pf_writes;
        track_ahead_q <= owed_q - {1'b0, first_fire} + {1'b0, pf_prefetch};
      end else if (first_fire && track_ahead_q != 2'd0) begin
        track_ahead_q <= track_ahead_q - 2'd1;
      end
      if (walk_fire && track_seen_q && walk_tag == track_tag) begin
        track_walked_q <= 1'b1;
      end
      if (wrreq_valid && wrreq_ready && wrreq_last && wrreq_tag == track_tag && track_walked_q) begin
        track_last_q <= 1'b1;
      end
      if (close_valid && close_tag == track_tag) begin
        track_closed_q <= 1'b1;
      end
    end
  end

  // DMA
  // Requests and responses are free, except that the tracked block's hazard entry closes only
  // after its last write request, as the write engine closes it on that request's response.
  always @(*) begin
    if (close_valid && close_tag == track_tag) begin
      assume(track_last_q);
    end
  end

  // INTERNALS
  // Connected by the proof script to the block sequence, the prefetch's first-request state and
  // the hazard entries' tags, for the helper invariants that make the order inductive.
  (* keep *) wire [ 2:0] probe_rrc_state;
  (* keep *) wire        probe_pf_active;
  (* keep *) wire        probe_pf_first;
  (* keep *) wire [15:0] probe_tag0;
  (* keep *) wire [15:0] probe_tag1;
  (* keep *) wire [15:0] probe_tag2;

  localparam [2:0] ST_RECV = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_WSTART = 3'd4;

  wire track_entry = (hz_open[0] && probe_tag0 == track_tag) ||
      (hz_open[1] && probe_tag1 == track_tag) || (hz_open[2] && probe_tag2 == track_tag);
  wire [1:0] first_due = {1'b0, probe_pf_active && probe_pf_first} +
      {1'b0, rdreq_valid && rdreq_first};

  // PROPERTIES
  // A first prefetch request of a later block finds the tracked block's write-back open in the
  // tracker until its last write is answered.
  always @(*) begin
    if (rst_n && first_fire && track_seen_q && track_harq_q && !track_closed_q &&
        track_ahead_q == 2'd0) begin
      assert(track_entry);
    end

    // helpers
    if (rst_n) begin
      assert(owed_q == first_due);
      assert(owed_q <= 2'd2);
      assert(!track_closed_q || track_last_q);
      assert(!track_last_q || track_walked_q);
      assert(!track_walked_q || track_seen_q);
      assert(!track_walked_q || !track_harq_q || track_closed_q || track_entry);
      if (track_seen_q && !track_walked_q) begin
        assert(owed_q == track_ahead_q);
        assert(probe_rrc_state == ST_RECV || probe_rrc_state == ST_FLUSH ||
               probe_rrc_state == ST_WSTART);
        assert(pf_tag == track_tag && pf_writes == track_harq_q);
      end
    end
  end

endmodule
