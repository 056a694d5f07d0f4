// Formal harness of mz_opk: completion records against their queues, and soft blocks against SOR.
module mz_opk_formal #(
    parameter ENGINES = 2
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [ENGINES-1:0]            hb_valid,
    input wire [ENGINES*128-1:0]        hb_data,
    input wire [ENGINES*8-1:0]          hb_nbits,
    input wire [ENGINES-1:0]            hb_last,
    input wire [ENGINES-1:0]            res_valid,
    input wire [ENGINES-1:0]            res_pass,
    input wire [ENGINES-1:0]            res_crc_ok,
    input wire [ENGINES-1:0]            res_syn_zero,
    input wire [ENGINES-1:0]            res_fallback,
    input wire [ENGINES-1:0]            res_aborted,
    input wire [ENGINES*8-1:0]          res_iter,
    input wire [ENGINES*8-1:0]          res_ed_iter,
    input wire [ENGINES*24-1:0]         res_crc,
    input wire [ENGINES*32-1:0]         res_app_writes,
    input wire [ENGINES*32-1:0]         res_decided_sum,
    input wire [ENGINES*6-1:0]          eng_job,
    input wire [ENGINES*8-1:0]          eng_cb,
    input wire [ENGINES*CBP_W-1:0]      eng_prm,
    input wire [ENGINES-1:0]            sor_done,
    input wire                          wb_valid,
    input wire [5:0]                    wb_job,
    input wire [7:0]                    wb_cb,
    input wire                          wb_rd_err,
    input wire                          wb_wr_err,
    input wire                          drop_valid,
    input wire [5:0]                    drop_job,
    input wire [7:0]                    drop_cb,
    input wire                          done_valid,
    input wire                          done_ready,
    input wire [5:0]                    done_job,
    input wire                          cbw_ready,
    input wire                          cpl_valid,
    input wire [63:0]                   cpl_addr,
    input wire [2:0]                    cpl_queue,
    input wire [5:0]                    cpl_job,
    input wire [511:0]                  cpl_rec,
    input wire                          wrreq_ready,
    input wire                          wr_ready,
    input wire                          wrrsp_valid,
    input wire [15:0]                   wrrsp_tag,
    input wire                          wrrsp_err,
    input wire                          enc_wrrsp_valid,
    input wire                          sor_wrrsp_valid
);

  localparam CBP_W = 464;
  localparam QUEUES = 8;
  localparam [1:0] KIND_STATUS = 2'd1;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam [2:0] BP_STATUS = 3'd4;

  wire [ENGINES-1:0]            hb_ready;
  wire [ENGINES-1:0]            res_ready;
  wire                          cbw_valid;
  wire [5:0]                    cbw_job;
  wire [7:0]                    cbw_cb;
  wire                          cbw_pass;
  wire [7:0]                    cbw_iter;
  wire                          cbw_fallback;
  wire                          cbw_aborted;
  wire [23:0]                   cbw_tbcrc;
  wire                          werr_valid;
  wire [5:0]                    werr_job;
  wire                          cpl_ready;
  wire                          cpl_done_valid;
  wire [2:0]                    cpl_done_queue;
  wire                          cpl_done_err;
  wire                          wrreq_valid;
  wire [63:0]                   wrreq_addr;
  wire [15:0]                   wrreq_beats;
  wire [3:0]                    wrreq_id;
  wire [15:0]                   wrreq_tag;
  wire                          wr_valid;
  wire [511:0]                  wr_data;
  wire [63:0]                   wr_strb;
  wire                          wr_last;
  wire                          idle;

  mz_opk #(
      .NUM_ENGINES(ENGINES),
      .CBP_W      (CBP_W)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .mz_opk_hb_valid_i             (hb_valid),
      .mz_opk_hb_ready_o             (hb_ready),
      .mz_opk_hb_data_i              (hb_data),
      .mz_opk_hb_nbits_i             (hb_nbits),
      .mz_opk_hb_last_i              (hb_last),
      .mz_opk_res_valid_i            (res_valid),
      .mz_opk_res_ready_o            (res_ready),
      .mz_opk_res_pass_i             (res_pass),
      .mz_opk_res_crc_ok_i           (res_crc_ok),
      .mz_opk_res_syn_zero_i         (res_syn_zero),
      .mz_opk_res_fallback_i         (res_fallback),
      .mz_opk_res_aborted_i          (res_aborted),
      .mz_opk_res_iter_i             (res_iter),
      .mz_opk_res_ed_iter_i          (res_ed_iter),
      .mz_opk_res_crc_i              (res_crc),
      .mz_opk_res_app_writes_i       (res_app_writes),
      .mz_opk_res_decided_sum_i      (res_decided_sum),
      .mz_opk_eng_job_i              (eng_job),
      .mz_opk_eng_cb_i               (eng_cb),
      .mz_opk_eng_prm_i              (eng_prm),
      .mz_opk_sor_done_i             (sor_done),
      .mz_opk_wb_valid_i             (wb_valid),
      .mz_opk_wb_job_i               (wb_job),
      .mz_opk_wb_cb_i                (wb_cb),
      .mz_opk_wb_rd_err_i            (wb_rd_err),
      .mz_opk_wb_wr_err_i            (wb_wr_err),
      .mz_opk_drop_valid_i           (drop_valid),
      .mz_opk_drop_job_i             (drop_job),
      .mz_opk_drop_cb_i              (drop_cb),
      .mz_opk_done_valid_i           (done_valid),
      .mz_opk_done_ready_i           (done_ready),
      .mz_opk_done_job_i             (done_job),
      .mz_opk_cbw_valid_o            (cbw_valid),
      .mz_opk_cbw_ready_i            (cbw_ready),
      .mz_opk_cbw_job_o              (cbw_job),
      .mz_opk_cbw_cb_o               (cbw_cb),
      .mz_opk_cbw_pass_o             (cbw_pass),
      .mz_opk_cbw_iter_o             (cbw_iter),
      .mz_opk_cbw_fallback_o         (cbw_fallback),
      .mz_opk_cbw_aborted_o          (cbw_aborted),
      .mz_opk_cbw_tbcrc_o            (cbw_tbcrc),
      .mz_opk_werr_valid_o           (werr_valid),
      .mz_opk_werr_job_o             (werr_job),
      .mz_opk_cpl_valid_i            (cpl_valid),
      .mz_opk_cpl_ready_o            (cpl_ready),
      .mz_opk_cpl_addr_i             (cpl_addr),
      .mz_opk_cpl_queue_i            (cpl_queue),
      .mz_opk_cpl_job_i              (cpl_job),
      .mz_opk_cpl_rec_i              (cpl_rec),
      .mz_opk_cpl_done_valid_o       (cpl_done_valid),
      .mz_opk_cpl_done_queue_o       (cpl_done_queue),
      .mz_opk_cpl_done_err_o         (cpl_done_err),
      .mz_opk_wrreq_valid_o          (wrreq_valid),
      .mz_opk_wrreq_ready_i          (wrreq_ready),
      .mz_opk_wrreq_addr_o           (wrreq_addr),
      .mz_opk_wrreq_beats_o          (wrreq_beats),
      .mz_opk_wrreq_id_o             (wrreq_id),
      .mz_opk_wrreq_tag_o            (wrreq_tag),
      .mz_opk_wr_valid_o             (wr_valid),
      .mz_opk_wr_ready_i             (wr_ready),
      .mz_opk_wr_data_o              (wr_data),
      .mz_opk_wr_strb_o              (wr_strb),
      .mz_opk_wr_last_o              (wr_last),
      .mz_opk_wrrsp_valid_i          (wrrsp_valid),
      .mz_opk_wrrsp_tag_i            (wrrsp_tag),
      .mz_opk_wrrsp_err_i            (wrrsp_err),
      .mz_opk_enc_wrrsp_valid_i      (enc_wrrsp_valid),
      .mz_opk_sor_wrrsp_valid_i      (sor_wrrsp_valid),
      .mz_opk_idle_o                 (idle)
  );

  wire cpl_fire = cpl_valid && cpl_ready;
  wire wrreq_fire = wrreq_valid && wrreq_ready;
  wire record_request = wrreq_fire && (wrreq_tag[15:14] == KIND_RECORD);
  wire record_response = wrrsp_valid && (wrrsp_tag[15:14] == KIND_RECORD);

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // JOB FRONT END AND DMA
  // The front end offers a record only for a queue with none in flight and holds it until taken.
  // The DMA answers a record write only while one of that queue is outstanding, with its tag.
  reg [QUEUES-1:0] inflight_q;  // record taken, done not yet given
  reg [       1:0] rec_open_q[0:QUEUES-1];
  reg              offer_wait_q;
  reg [       2:0] offer_queue_q;
  reg [       5:0] offer_job_q;
  integer          index;

  always @(posedge clk) begin
    offer_wait_q  <= cpl_valid && !cpl_ready;
    offer_queue_q <= cpl_queue;
    offer_job_q   <= cpl_job;
  end

  always @(*) begin
    if (cpl_valid) begin
      assume(!inflight_q[cpl_queue]);
    end
    if (started && offer_wait_q) begin
      assume(cpl_valid && cpl_queue == offer_queue_q && cpl_job == offer_job_q);
    end
    if (record_response) begin
      assume(wrrsp_tag[13:3] == 11'd0);
      assume(rec_open_q[wrrsp_tag[2:0]] != 2'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {QUEUES{1'b0}};
      for (index = 0; index < QUEUES; index = index + 1) begin
        rec_open_q[index] <= 2'd0;
      end
    end else begin
      if (cpl_fire) begin
        inflight_q[cpl_queue] <= 1'b1;
      end
      if (cpl_done_valid) begin
        inflight_q[cpl_done_queue] <= 1'b0;
      end
      for (index = 0; index < QUEUES; index = index + 1) begin
        rec_open_q[index] <= rec_open_q[index] +
            (record_request && wrreq_tag[2:0] == index) -
            (record_response && wrrsp_tag[2:0] == index);
      end
    end
  end

  // INTERNALS
  // Connected by the proof script to the packer's records in flight.
  (* keep *) wire [QUEUES-1:0] probe_record_valid;
  (* keep *) wire [QUEUES-1:0] probe_record_rewrite;
  (* keep *) wire [QUEUES-1:0] probe_record_rewritten;
  (* keep *) wire [       2:0] probe_write_state;
  (* keep *) wire [       2:0] probe_write_next;
  (* keep *) wire              probe_follow;        // a record follows the context in flight
  (* keep *) wire [       2:0] probe_follow_queue;
  (* keep *) wire [       1:0] probe_write_kind;
  (* keep *) wire [       2:0] probe_block_state;
  (* keep *) wire              probe_block_engine;
  (* keep *) wire              probe_block_soft;
  (* keep *) wire [ENGINES-1:0] probe_soft_seen;

  // SOFT OUTPUT
  // SOR done pulses are free, before or after the block's hard bits. A pulse counts for the
  // engine's block until the engine's result is taken.
  wire [ENGINES-1:0] result_taken = res_valid & res_ready;
  reg  [ENGINES-1:0] soft_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_done_q <= {ENGINES{1'b0}};
    end else begin
      soft_done_q <= (soft_done_q | sor_done) & ~result_taken;
    end
  end

  // PROPERTIES
  // A done names a queue with a record taken and not yet done, so every record gets one done and a
  // queue's records complete in the order the front end offers them.
  always @(*) begin
    if (rst_n) begin
      if (cpl_done_valid) begin
        assert(inflight_q[cpl_done_queue]);
      end
      if (wrreq_valid && wrreq_tag[15:14] == KIND_RECORD) begin
        assert(inflight_q[wrreq_tag[2:0]] && wrreq_tag[13:3] == 11'd0);
      end

      // helpers
      assert(probe_write_state <= 3'd3 && probe_write_next <= 3'd3);
      assert(!wrreq_valid || probe_write_state == 3'd1);
      assert(!probe_follow || probe_write_state == 3'd1 || probe_write_state == 3'd2);
      assert(!probe_follow || probe_write_next == 3'd2);
      assert(!(probe_follow && wrreq_valid) || wrreq_tag[15:14] == 2'd3);

      // A block with SOFT_EN has its status record requested and its result taken only after a
      // done of its engine.
      if (wrreq_valid && wrreq_tag[15:14] == KIND_STATUS && probe_block_soft) begin
        assert(soft_done_q[probe_block_engine]);
      end
      if ((result_taken & ~res_aborted) != '0 && probe_block_soft) begin
        assert(soft_done_q[probe_block_engine]);
      end

      // helpers
      assert(probe_soft_seen == soft_done_q);
      assert(!(wrreq_valid && wrreq_tag[15:14] == KIND_STATUS) || probe_block_state == BP_STATUS);
      assert(!(probe_write_state != 3'd0 && probe_write_kind == KIND_STATUS) ||
             probe_block_state == BP_STATUS);
      assert(!(probe_block_state == BP_STATUS && probe_block_soft) || soft_done_q[probe_block_engine]);
    end
  end

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
      always @(*) begin
        if (rst_n) begin
          // helpers
          assert(probe_record_valid[queue] == (inflight_q[queue] &&
                 !(cpl_done_valid && cpl_done_queue == queue)));
          assert(rec_open_q[queue] <= 2'd1);
          assert(rec_open_q[queue] == 2'd0 || probe_record_valid[queue]);
          assert(!probe_record_rewrite[queue] || probe_record_rewritten[queue]);
          assert(!(probe_follow && probe_follow_queue == queue) ||
                 (probe_record_valid[queue] && rec_open_q[queue] == 2'd0 && !probe_record_rewrite[queue]));
          assert(!probe_record_rewrite[queue] ||
                 (probe_record_valid[queue] && rec_open_q[queue] == 2'd0));
          assert(!(wrreq_valid && wrreq_tag[15:14] == KIND_RECORD && wrreq_tag[2:0] == queue) ||
                 (rec_open_q[queue] == 2'd0 && !probe_record_rewrite[queue]));
        end
      end
    end
  endgenerate

endmodule
