// Transport-block manager: per-job code-block bookkeeping, parameters, TB CRC and completion.
module mz_tbm #(
    parameter NUM_ENGINES = 2,
    parameter JOBS_PER_QUEUE = 4,
    parameter CBP_W = 464,  // MZ_CBP_W, never overridden
    parameter X_USED = 320,  // MZ_X_USED, never overridden
    parameter XW_W = 393  // MZ_XW_W, never overridden
) (
    input  wire             clk,
    input  wire             rst_n,

    // JOB EVENTS
    input  wire             mz_tbm_job_valid_i,
    input  wire [      5:0] mz_tbm_job_id_i,
    input  wire [      7:0] mz_tbm_job_err_i,
    input  wire [    511:0] mz_tbm_job_desc_i,
    input  wire [      7:0] mz_tbm_job_sched_i,  // C', blocks scheduled
    input  wire [      7:0] mz_tbm_abort_i,
    input  wire             mz_tbm_closed_i,

    // CBG CONTEXT
    input  wire             mz_tbm_ctx_valid_i,
    input  wire [      5:0] mz_tbm_ctx_job_i,
    input  wire             mz_tbm_ctx_err_i,
    input  wire [ X_USED-1:0] mz_tbm_ctx_rec_i,

    // CODE-BLOCK PARAMETERS
    input  wire             mz_tbm_cbq_valid_i,
    output wire             mz_tbm_cbq_ready_o,
    input  wire [      5:0] mz_tbm_cbq_job_i,
    input  wire [      7:0] mz_tbm_cbq_cb_i,  // j, the scheduled block
    output wire             mz_tbm_cbp_valid_o,
    input  wire             mz_tbm_cbp_ready_i,
    output wire [CBP_W-1:0] mz_tbm_cbp_prm_o,

    // CODE-BLOCK EVENTS
    input  wire             mz_tbm_wb_valid_i,
    input  wire [      5:0] mz_tbm_wb_job_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      7:0] mz_tbm_wb_cb_i,  // blocks are counted per job
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             mz_tbm_wb_rd_err_i,
    input  wire             mz_tbm_wb_wr_err_i,
    input  wire             mz_tbm_drop_valid_i,
    input  wire [      5:0] mz_tbm_drop_job_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      7:0] mz_tbm_drop_cb_i,  // blocks are counted per job
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             mz_tbm_cbw_valid_i,
    output wire             mz_tbm_cbw_ready_o,
    input  wire [      5:0] mz_tbm_cbw_job_i,
    input  wire [      7:0] mz_tbm_cbw_cb_i,
    input  wire             mz_tbm_cbw_pass_i,
    input  wire [      7:0] mz_tbm_cbw_iter_i,
    input  wire             mz_tbm_cbw_fallback_i,
    input  wire             mz_tbm_cbw_aborted_i,
    input  wire [     23:0] mz_tbm_cbw_tbcrc_i,
    input  wire             mz_tbm_werr_valid_i,
    input  wire [      5:0] mz_tbm_werr_job_i,

    // COMPLETION
    output reg              mz_tbm_done_valid_o,
    input  wire             mz_tbm_done_ready_i,
    output reg  [      5:0] mz_tbm_done_job_o,
    output wire [    511:0] mz_tbm_done_rec_o,
    output reg  [   XW_W-1:0] mz_tbm_done_ctx_o,
    output wire             mz_tbm_idle_o
);

`include "mz_defs.vh"

  localparam SLOT_W = (JOBS_PER_QUEUE <= 2) ? 1 : (JOBS_PER_QUEUE <= 4) ? 2 : 3;
  localparam NUM_SLOTS = MZ_NUM_QUEUES << SLOT_W;
  localparam INDEX_W = 3 + SLOT_W;
  localparam TERM_DEPTH = (NUM_ENGINES > 2) ? 8 : 4;
  localparam SETTLE = 3'd7;  // cycles an abort or close must hold before a job is ended by it
  localparam K0_ENTRY_W = 6 + 2 + 1 + 16 + 9;
  localparam RECORD_W = 8 + 8 + 8 + 4 + 24 + 16 + 1;
  localparam REC_USED = 160;

  // The job of every slot index, with its slot bits widened to the 3 of a job id.
  function [5:0] index_job;
    input [5:0] slot_number;
    reg [5:0] slot_mask;
    begin
      slot_mask = (6'd1 << SLOT_W) - 6'd1;
      index_job = ((slot_number >> SLOT_W) << 3) | (slot_number & slot_mask);
    end
  endfunction

  // JOB EVENT FIELDS
  // Encode jobs without a descriptor error belong to the encoder and rate matcher alone.
  wire        job_new = mz_tbm_job_valid_i && (mz_tbm_job_err_i == MZ_DE_NONE) &&
      (mz_tbm_job_desc_i[MZ_D_OP+:2] == MZ_OP_DECODE);
  wire [ 7:0] new_c = mz_tbm_job_desc_i[MZ_D_C+:8];
  wire [15:0] new_kp = mz_tbm_job_desc_i[MZ_D_KP+:16];
  wire [23:0] new_tbs = mz_tbm_job_desc_i[MZ_D_TBS+:24];
  wire [15:0] new_segment = (new_c > 8'd1) ? (new_kp - 16'd24) : new_kp;
  wire [ 1:0] new_tb_sel = (new_tbs > 24'd3824) ? MZ_CRC_24A : MZ_CRC_16;
  wire        new_cbg = mz_tbm_job_desc_i[MZ_D_CBG_EN];
  wire [ 7:0] new_target = new_cbg ? mz_tbm_job_sched_i : new_c;

  // ABORT AND CLOSE SETTLING
  // A block whose first beat was taken just before an abort or close asks for its parameters a
  // few cycles later, so the abort ends a job only after it has held for SETTLE cycles.
  reg  [ 2:0] abort_age_q   [0:MZ_NUM_QUEUES-1];
  reg  [ 2:0] closed_age_q;
  wire [ 7:0] abort_settled;
  wire        closed_settled = (closed_age_q == SETTLE);

  genvar queue;

  generate
    for (queue = 0; queue < MZ_NUM_QUEUES; queue = queue + 1) begin : g_settle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          abort_age_q[queue] <= 3'd0;
        end else if (!mz_tbm_abort_i[queue]) begin
          abort_age_q[queue] <= 3'd0;
        end else if (abort_age_q[queue] != SETTLE) begin
          abort_age_q[queue] <= abort_age_q[queue] + 3'd1;
        end
      end
      assign abort_settled[queue] = (abort_age_q[queue] == SETTLE);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_age_q <= 3'd0;
    end else if (!mz_tbm_closed_i) begin
      closed_age_q <= 3'd0;
    end else if (closed_age_q != SETTLE) begin
      closed_age_q <= closed_age_q + 3'd1;
    end
  end

  // K0 DIVIDER
  wire                  k0_queue_valid;
  wire                  k0_queue_ready;
  wire [K0_ENTRY_W-1:0] k0_queue_data;
  wire                  k0_push_ready_unused;
  wire [   INDEX_W+1-1:0] k0_count_unused;
  wire                  k0_done;
  wire [           5:0] k0_done_job;
  wire [          15:0] k0_done_value;
  wire                  k0_idle;

  mz_fifo #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(K0_ENTRY_W)
  ) u_k0_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_new),
      .push_ready(k0_push_ready_unused),
      .push_data ({
        mz_tbm_job_id_i,
        mz_tbm_job_desc_i[MZ_D_RV+:2],
        mz_tbm_job_desc_i[MZ_D_BG],
        mz_tbm_job_desc_i[MZ_D_NCB+:16],
        mz_tbm_job_desc_i[MZ_D_ZC+:9]
      }),
      .pop_valid (k0_queue_valid),
      .pop_ready (k0_queue_ready),
      .pop_data  (k0_queue_data),
      .count     (k0_count_unused)
  );

  mz_tbm_k0 u_k0 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_tbm_k0_in_valid_i (k0_queue_valid),
      .mz_tbm_k0_in_ready_o (k0_queue_ready),
      .mz_tbm_k0_in_job_i   (k0_queue_data[K0_ENTRY_W-1-:6]),
      .mz_tbm_k0_in_rv_i    (k0_queue_data[K0_ENTRY_W-7-:2]),
      .mz_tbm_k0_in_bg_i    (k0_queue_data[K0_ENTRY_W-9]),
      .mz_tbm_k0_in_ncb_i   (k0_queue_data[K0_ENTRY_W-10-:16]),
      .mz_tbm_k0_in_zc_i    (k0_queue_data[8:0]),
      .mz_tbm_k0_out_valid_o(k0_done),
      .mz_tbm_k0_out_job_o  (k0_done_job),
      .mz_tbm_k0_out_k0_o   (k0_done_value),
      .mz_tbm_k0_idle_o     (k0_idle)
  );

  // PER-SLOT STATE
  wire [     NUM_SLOTS-1:0] slot_valid;
  wire [     NUM_SLOTS-1:0] slot_complete;
  wire [     NUM_SLOTS-1:0] slot_k0_valid;
  wire [  NUM_SLOTS*16-1:0] slot_k0;
  wire [  NUM_SLOTS*8-1:0] slot_c;
  wire [ NUM_SLOTS*16-1:0] slot_segment;
  wire [  NUM_SLOTS*2-1:0] slot_tb_sel;
  wire [NUM_SLOTS*RECORD_W-1:0] slot_record;
  wire [     NUM_SLOTS-1:0] select_onehot;
  wire [     NUM_SLOTS-1:0] slot_finish;
  wire [     NUM_SLOTS-1:0] slot_ended;
  wire [     NUM_SLOTS-1:0] slot_whole;  // every block started and completed
  wire [     NUM_SLOTS-1:0] slot_cbg;
  wire [     NUM_SLOTS-1:0] slot_merged;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     NUM_SLOTS-1:0] slot_ctx_wait;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     NUM_SLOTS-1:0] slot_groups_valid;

  wire                      cbq_fire = mz_tbm_cbq_valid_i && mz_tbm_cbq_ready_o;
  wire                      cbw_fire = mz_tbm_cbw_valid_i && mz_tbm_cbw_ready_o;
  wire                      term_valid;
  wire [               5:0] term_job;
  wire [              23:0] term_value;
  wire [               7:0] term_cb;
  wire                      term_pass;

  genvar index;

  generate
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin : g_slot
      localparam [5:0] JOB = index_job(index[5:0]);
      localparam integer SLOT = index % (1 << SLOT_W);
      localparam integer QUEUE = index >> SLOT_W;

      if (SLOT < JOBS_PER_QUEUE) begin : g_used
        reg         valid_q;
        reg  [ 7:0] c_q;
        reg  [ 7:0] target_q;  // blocks to count
        reg  [15:0] segment_q;
        reg  [ 1:0] tb_sel_q;
        reg         k0_valid_q;
        reg  [15:0] k0_q;
        reg  [ 7:0] started_q;
        reg  [ 7:0] wb_q;
        reg  [ 7:0] written_q;
        reg  [ 7:0] dropped_q;
        reg  [ 7:0] terms_q;
        reg  [ 7:0] passed_q;
        reg  [ 7:0] max_iter_q;
        reg  [15:0] iter_sum_q;
        reg         rd_err_q;
        reg         wr_err_q;
        reg         fallback_q;
        reg         data_err_q;
        reg  [23:0] crc_q;
        reg         block_aborted_q;

        wire        init = job_new && (mz_tbm_job_id_i == JOB);
        wire        hit_cbq = cbq_fire && (mz_tbm_cbq_job_i == JOB);
        wire        hit_wb = mz_tbm_wb_valid_i && (mz_tbm_wb_job_i == JOB);
        wire        hit_drop = mz_tbm_drop_valid_i && (mz_tbm_drop_job_i == JOB);
        wire        hit_cbw = cbw_fire && (mz_tbm_cbw_job_i == JOB);
        wire        hit_werr = mz_tbm_werr_valid_i && (mz_tbm_werr_job_i == JOB);
        wire        hit_term = term_valid && (term_job == JOB);
        wire        hit_k0 = k0_done && (k0_done_job == JOB);
        reg         asking_q;
        wire [ 8:0] finished = {1'b0, written_q} + {1'b0, dropped_q};
        wire        drained = (wb_q == started_q) && (finished == {1'b0, started_q}) &&
            (terms_q == written_q) && !asking_q && k0_valid_q;
        wire        ended = abort_settled[QUEUE] || (closed_settled && (started_q != target_q));
        wire        finish = valid_q && drained && ((started_q == target_q) || ended);

        // An abort that finds every block of the job completed leaves its context as completed
        wire        whole = (started_q == target_q) && (dropped_q == 8'd0) && !block_aborted_q;

        // The request is taken a cycle late to keep DSP's request register off the completion
        // select. A request starts at most a cycle after an abort, well before the abort settles,
        // and a job that is not ended has no request once its last block has started.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            asking_q <= 1'b0;
          end else begin
            asking_q <= mz_tbm_cbq_valid_i && (mz_tbm_cbq_job_i == JOB);
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q    <= 1'b0;
            c_q        <= 8'd0;
            target_q   <= 8'd0;
            segment_q  <= 16'd0;
            tb_sel_q   <= 2'd0;
            k0_valid_q <= 1'b0;
            k0_q       <= 16'd0;
            started_q  <= 8'd0;
            wb_q       <= 8'd0;
            written_q  <= 8'd0;
            dropped_q  <= 8'd0;
            terms_q    <= 8'd0;
            passed_q   <= 8'd0;
            max_iter_q <= 8'd0;
            iter_sum_q <= 16'd0;
            rd_err_q   <= 1'b0;
            wr_err_q   <= 1'b0;
            fallback_q <= 1'b0;
            data_err_q <= 1'b0;
            crc_q      <= 24'd0;
            block_aborted_q <= 1'b0;
          end else if (init) begin
            valid_q    <= 1'b1;
            c_q        <= new_c;
            target_q   <= new_target;
            segment_q  <= new_segment;
            tb_sel_q   <= new_tb_sel;
            k0_valid_q <= 1'b0;
            k0_q       <= 16'd0;
            started_q  <= 8'd0;
            wb_q       <= 8'd0;
            written_q  <= 8'd0;
            dropped_q  <= 8'd0;
            terms_q    <= 8'd0;
            passed_q   <= 8'd0;
            max_iter_q <= 8'd0;
            iter_sum_q <= 16'd0;
            rd_err_q   <= 1'b0;
            wr_err_q   <= 1'b0;
            fallback_q <= 1'b0;
            data_err_q <= 1'b0;
            crc_q      <= 24'd0;
            block_aborted_q <= 1'b0;
          end else begin
            if (select_onehot[index]) begin
              valid_q <= 1'b0;
            end
            if (hit_k0) begin
              k0_valid_q <= 1'b1;
              k0_q       <= k0_done_value;
            end
            if (hit_cbq) begin
              started_q <= started_q + 8'd1;
            end
            if (hit_wb) begin
              wb_q     <= wb_q + 8'd1;
              rd_err_q <= rd_err_q | mz_tbm_wb_rd_err_i;
              wr_err_q <= wr_err_q | mz_tbm_wb_wr_err_i;
            end
            if (hit_drop) begin
              dropped_q <= dropped_q + 8'd1;
            end
            if (hit_cbw) begin
              written_q  <= written_q + 8'd1;
              passed_q   <= passed_q + {7'd0, mz_tbm_cbw_pass_i && !mz_tbm_cbw_aborted_i};
              max_iter_q <= (mz_tbm_cbw_iter_i > max_iter_q) ? mz_tbm_cbw_iter_i : max_iter_q;
              iter_sum_q <= iter_sum_q + {8'd0, mz_tbm_cbw_iter_i};
              fallback_q <= fallback_q | mz_tbm_cbw_fallback_i;
              block_aborted_q <= block_aborted_q | mz_tbm_cbw_aborted_i;
            end
            if (hit_werr) begin
              data_err_q <= 1'b1;
            end
            if (hit_term) begin
              terms_q <= terms_q + 8'd1;
              crc_q   <= crc_q ^ term_value;
            end
          end
        end

        assign slot_valid[index] = valid_q;
        assign slot_finish[index] = finish;
        assign slot_ended[index] = ended;
        assign slot_whole[index] = whole;
        assign slot_complete[index] = finish && (!slot_cbg[index] || slot_merged[index]);
        assign slot_k0_valid[index] = k0_valid_q;
        assign slot_k0[index*16+:16] = k0_q;
        assign slot_c[index*8+:8] = c_q;
        assign slot_segment[index*16+:16] = segment_q;
        assign slot_tb_sel[index*2+:2] = tb_sel_q;
        assign slot_record[index*RECORD_W+:RECORD_W] = {
          ended,
          iter_sum_q,
          crc_q,
          data_err_q,
          fallback_q,
          wr_err_q,
          rd_err_q,
          max_iter_q,
          passed_q,
          c_q
        };
      end else begin : g_unused
        assign slot_valid[index] = 1'b0;
        assign slot_finish[index] = 1'b0;
        assign slot_ended[index] = 1'b0;
        assign slot_whole[index] = 1'b0;
        assign slot_complete[index] = 1'b0;
        assign slot_k0_valid[index] = 1'b0;
        assign slot_k0[index*16+:16] = 16'd0;
        assign slot_c[index*8+:8] = 8'd0;
        assign slot_segment[index*16+:16] = 16'd0;
        assign slot_tb_sel[index*2+:2] = 2'd0;
        assign slot_record[index*RECORD_W+:RECORD_W] = {RECORD_W{1'b0}};
      end
    end
  endgenerate

  // PARAMETER SERVER
  wire        cbp_idle;
  wire        groups_wr_en;
  wire [ 5:0] groups_wr_job;
  wire [63:0] groups_sched_ends;
  wire [63:0] groups_offsets;

  mz_tbm_cbp #(
      .SLOT_W   (SLOT_W),
      .NUM_SLOTS(NUM_SLOTS),
      .CBP_W    (CBP_W)
  ) u_cbp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_tbm_cbp_wr_en_i    (job_new),
      .mz_tbm_cbp_wr_job_i   (mz_tbm_job_id_i),
      .mz_tbm_cbp_wr_desc_i  (mz_tbm_job_desc_i),
      .mz_tbm_cbp_k0_valid_i (slot_k0_valid),
      .mz_tbm_cbp_k0_i       (slot_k0),
      .mz_tbm_cbp_groups_wr_en_i(groups_wr_en),
      .mz_tbm_cbp_groups_wr_job_i(groups_wr_job),
      .mz_tbm_cbp_groups_sched_ends_i(groups_sched_ends),
      .mz_tbm_cbp_groups_offsets_i(groups_offsets),
      .mz_tbm_cbp_groups_valid_i(slot_groups_valid),
      .mz_tbm_cbp_req_valid_i(mz_tbm_cbq_valid_i),
      .mz_tbm_cbp_req_ready_o(mz_tbm_cbq_ready_o),
      .mz_tbm_cbp_req_job_i  (mz_tbm_cbq_job_i),
      .mz_tbm_cbp_req_cb_i   (mz_tbm_cbq_cb_i),
      .mz_tbm_cbp_valid_o    (mz_tbm_cbp_valid_o),
      .mz_tbm_cbp_ready_i    (mz_tbm_cbp_ready_i),
      .mz_tbm_cbp_prm_o      (mz_tbm_cbp_prm_o),
      .mz_tbm_cbp_idle_o     (cbp_idle)
  );

  // TB CRC TERMS
  wire [INDEX_W-1:0] cbw_index = {mz_tbm_cbw_job_i[5:3], mz_tbm_cbw_job_i[SLOT_W-1:0]};
  wire               tbcrc_idle;

  mz_tbm_tbcrc #(
      .DEPTH(TERM_DEPTH)
  ) u_tbcrc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_tbm_tbcrc_in_valid_i (mz_tbm_cbw_valid_i),
      .mz_tbm_tbcrc_in_ready_o (mz_tbm_cbw_ready_o),
      .mz_tbm_tbcrc_in_job_i   (mz_tbm_cbw_job_i),
      .mz_tbm_tbcrc_in_cb_i    (mz_tbm_cbw_cb_i),
      .mz_tbm_tbcrc_in_c_i     (slot_c[cbw_index*8+:8]),
      .mz_tbm_tbcrc_in_seg_i   (slot_segment[cbw_index*16+:16]),
      .mz_tbm_tbcrc_in_sel_i   (slot_tb_sel[cbw_index*2+:2]),
      .mz_tbm_tbcrc_in_crc_i   (mz_tbm_cbw_tbcrc_i),
      .mz_tbm_tbcrc_in_pass_i  (mz_tbm_cbw_pass_i && !mz_tbm_cbw_aborted_i),
      .mz_tbm_tbcrc_out_valid_o(term_valid),
      .mz_tbm_tbcrc_out_job_o  (term_job),
      .mz_tbm_tbcrc_out_term_o (term_value),
      .mz_tbm_tbcrc_out_cb_o   (term_cb),
      .mz_tbm_tbcrc_out_pass_o (term_pass),
      .mz_tbm_tbcrc_idle_o     (tbcrc_idle)
  );

  // CODE-BLOCK GROUPS
  /* verilator lint_off UNUSEDSIGNAL */
  wire             cbg_ctx_room;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      7:0] cbg_ack;
  wire [      7:0] cbg_passed;
  wire [     23:0] cbg_remainder;
  wire             cbg_all;
  wire             cbg_ctx_err;
  wire [ XW_W-1:0] cbg_ctx;
  wire             cbg_idle;

  mz_tbm_cbg #(
      .SLOT_W   (SLOT_W),
      .NUM_SLOTS(NUM_SLOTS),
      .X_USED   (X_USED),
      .XW_W     (XW_W)
  ) u_cbg (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .mz_tbm_cbg_start_valid_i      (job_new),
      .mz_tbm_cbg_start_job_i        (mz_tbm_job_id_i),
      .mz_tbm_cbg_start_desc_i       (mz_tbm_job_desc_i),
      .mz_tbm_cbg_groups_wr_en_o     (groups_wr_en),
      .mz_tbm_cbg_groups_wr_job_o    (groups_wr_job),
      .mz_tbm_cbg_groups_sched_ends_o(groups_sched_ends),
      .mz_tbm_cbg_groups_offsets_o   (groups_offsets),
      .mz_tbm_cbg_groups_valid_o     (slot_groups_valid),
      .mz_tbm_cbg_slot_cbg_o         (slot_cbg),
      .mz_tbm_cbg_term_valid_i       (term_valid),
      .mz_tbm_cbg_term_job_i         (term_job),
      .mz_tbm_cbg_term_cb_i          (term_cb),
      .mz_tbm_cbg_term_pass_i        (term_pass),
      .mz_tbm_cbg_term_value_i       (term_value),
      .mz_tbm_cbg_ctx_valid_i        (mz_tbm_ctx_valid_i),
      .mz_tbm_cbg_ctx_job_i          (mz_tbm_ctx_job_i),
      .mz_tbm_cbg_ctx_err_i          (mz_tbm_ctx_err_i),
      .mz_tbm_cbg_ctx_rec_i          (mz_tbm_ctx_rec_i),
      .mz_tbm_cbg_ctx_room_o         (cbg_ctx_room),
      .mz_tbm_cbg_finish_i           (slot_finish),
      .mz_tbm_cbg_aborted_i          (slot_ended & ~slot_whole),
      .mz_tbm_cbg_merged_o           (slot_merged),
      .mz_tbm_cbg_ctx_wait_o         (slot_ctx_wait),
      .mz_tbm_cbg_result_ack_o       (cbg_ack),
      .mz_tbm_cbg_result_passed_o    (cbg_passed),
      .mz_tbm_cbg_result_remainder_o (cbg_remainder),
      .mz_tbm_cbg_result_all_o       (cbg_all),
      .mz_tbm_cbg_result_ctx_err_o   (cbg_ctx_err),
      .mz_tbm_cbg_result_ctx_o       (cbg_ctx),
      .mz_tbm_cbg_idle_o             (cbg_idle)
  );

  // COMPLETION SELECT
  wire                 done_fire = mz_tbm_done_valid_o && mz_tbm_done_ready_i;
  wire                 select_open = !mz_tbm_done_valid_o || done_fire;
  reg  [ RECORD_W-1:0] selected_record;
  reg  [          5:0] selected_job;
  reg                  done_aborted_q;
  reg  [ RECORD_W-2:0] done_fields_q;
  reg                  done_cbg_q;
  reg  [          7:0] done_ack_q;
  reg  [          7:0] done_cbg_passed_q;
  reg  [         23:0] done_remainder_q;
  reg                  done_all_q;
  reg                  done_ctx_err_q;
  wire                 selected_cbg = |(select_onehot & slot_cbg);

  // lowest complete slot first
  wire [NUM_SLOTS-1:0] lowest_complete = slot_complete & (~slot_complete + 1'b1);

  assign select_onehot = select_open ? lowest_complete : {NUM_SLOTS{1'b0}};

  integer pick;

  always @(*) begin
    selected_record = {RECORD_W{1'b0}};
    selected_job    = 6'd0;
    for (pick = 0; pick < NUM_SLOTS; pick = pick + 1) begin
      if (select_onehot[pick]) begin
        selected_record = selected_record | slot_record[pick*RECORD_W+:RECORD_W];
        selected_job    = selected_job | index_job(pick[5:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_tbm_done_valid_o <= 1'b0;
      mz_tbm_done_job_o   <= 6'd0;
      done_aborted_q      <= 1'b0;
      done_fields_q       <= {(RECORD_W - 1) {1'b0}};
      done_cbg_q          <= 1'b0;
      done_ack_q          <= 8'd0;
      done_cbg_passed_q   <= 8'd0;
      done_remainder_q    <= 24'd0;
      done_all_q          <= 1'b0;
      done_ctx_err_q      <= 1'b0;
      mz_tbm_done_ctx_o   <= {XW_W{1'b0}};
    end else if (select_open) begin
      mz_tbm_done_valid_o <= |slot_complete;
      mz_tbm_done_job_o   <= selected_job;
      done_aborted_q      <= selected_record[RECORD_W-1];
      done_fields_q       <= selected_record[RECORD_W-2:0];
      done_cbg_q          <= selected_cbg;
      done_ack_q          <= cbg_ack;
      done_cbg_passed_q   <= cbg_passed;
      done_remainder_q    <= cbg_remainder;
      done_all_q          <= cbg_all;
      done_ctx_err_q      <= cbg_ctx_err;
      mz_tbm_done_ctx_o   <= selected_cbg ? cbg_ctx : {XW_W{1'b0}};
    end
  end

  // RECORD
  wire [ 7:0] rec_c = done_fields_q[7:0];
  wire [ 7:0] rec_blocks_passed = done_fields_q[15:8];
  wire [ 7:0] rec_max_iter = done_fields_q[23:16];
  wire        rec_rd_err = done_fields_q[24];
  wire        rec_wr_err = done_fields_q[25];
  wire        rec_fallback = done_fields_q[26];
  wire        rec_data_err = done_fields_q[27];
  wire [23:0] rec_crc_sum = done_fields_q[51:28];
  wire [15:0] rec_iter_sum = done_fields_q[67:52];
  wire [ 7:0] rec_passed = done_cbg_q ? done_cbg_passed_q : rec_blocks_passed;
  wire [23:0] rec_crc = done_cbg_q ? done_remainder_q : rec_crc_sum;
  wire        rec_crc_ok = (rec_crc == 24'd0);
  wire        rec_all_passed = done_cbg_q ? done_all_q : (rec_passed == rec_c);
  reg  [REC_USED-1:0] record;

  always @(*) begin
    record = {REC_USED{1'b0}};
    if (done_aborted_q) begin
      record[MZ_C_STATUS+:8] = MZ_ST_ABORTED;
    end else begin
      if (rec_data_err) begin
        record[MZ_C_STATUS+:8] = MZ_ST_WRITE_ERR;
      end else if (rec_all_passed && rec_crc_ok) begin
        record[MZ_C_STATUS+:8] = MZ_ST_OK;
      end else begin
        record[MZ_C_STATUS+:8] = MZ_ST_DECODE_FAIL;
      end
      record[MZ_C_NUM_CB+:8]     = rec_c;
      record[MZ_C_CB_PASSED+:8]  = rec_passed;
      record[MZ_C_MAX_ITER+:8]   = rec_max_iter;
      record[MZ_C_TB_CRC_OK]     = rec_crc_ok;
      record[MZ_C_HARQ_RD_ERR]   = rec_rd_err;
      record[MZ_C_HARQ_WR_ERR]   = rec_wr_err;
      record[MZ_C_FALLBACK]      = rec_fallback;
      record[MZ_C_DATA_WR_ERR]   = rec_data_err;
      record[MZ_C_TB_CRC+:24]    = rec_crc;
      record[MZ_C_ITER_SUM+:32]  = {16'd0, rec_iter_sum};
      record[MZ_C_CBG_CTX_ERR]   = done_cbg_q && done_ctx_err_q;
      record[MZ_C_CBG_ACK+:8]    = done_cbg_q ? done_ack_q : 8'd0;
    end
  end

  assign mz_tbm_done_rec_o = {{(512 - REC_USED) {1'b0}}, record};

  assign mz_tbm_idle_o = !(|slot_valid) && k0_idle && !k0_queue_valid && cbp_idle && tbcrc_idle && cbg_idle &&
      !mz_tbm_done_valid_o;

endmodule
