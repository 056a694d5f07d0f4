// Output packer: hard bits and CB status records of decoded blocks, and completion records.
module mz_opk #(
    parameter NUM_ENGINES = 2,
    parameter CBP_W = 464,  // MZ_CBP_W, never overridden
    parameter XW_W = 393    // MZ_XW_W, never overridden
) (
    input  wire                         clk,
    input  wire                         rst_n,

    // ENGINE HARD BITS
    input  wire [          NUM_ENGINES-1:0] mz_opk_hb_valid_i,
    output wire [          NUM_ENGINES-1:0] mz_opk_hb_ready_o,
    input  wire [      NUM_ENGINES*128-1:0] mz_opk_hb_data_i,
    input  wire [        NUM_ENGINES*8-1:0] mz_opk_hb_nbits_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_hb_last_i,

    // ENGINE RESULTS
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_valid_i,
    output wire [          NUM_ENGINES-1:0] mz_opk_res_ready_o,
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_pass_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_crc_ok_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_syn_zero_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_fallback_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_res_aborted_i,
    input  wire [        NUM_ENGINES*8-1:0] mz_opk_res_iter_i,
    input  wire [        NUM_ENGINES*8-1:0] mz_opk_res_ed_iter_i,
    input  wire [       NUM_ENGINES*24-1:0] mz_opk_res_crc_i,
    input  wire [       NUM_ENGINES*32-1:0] mz_opk_res_app_writes_i,
    input  wire [       NUM_ENGINES*32-1:0] mz_opk_res_decided_sum_i,

    // BLOCK ON EACH ENGINE
    input  wire [        NUM_ENGINES*6-1:0] mz_opk_eng_job_i,
    input  wire [        NUM_ENGINES*8-1:0] mz_opk_eng_cb_i,
    input  wire [    NUM_ENGINES*CBP_W-1:0] mz_opk_eng_prm_i,
    input  wire [          NUM_ENGINES-1:0] mz_opk_sor_done_i,  // pulse: last soft-output request issued

    // CODE-BLOCK EVENTS
    input  wire                             mz_opk_wb_valid_i,
    input  wire [                      5:0] mz_opk_wb_job_i,
    input  wire [                      7:0] mz_opk_wb_cb_i,
    input  wire                             mz_opk_wb_rd_err_i,
    input  wire                             mz_opk_wb_wr_err_i,
    input  wire                             mz_opk_drop_valid_i,
    input  wire [                      5:0] mz_opk_drop_job_i,
    input  wire [                      7:0] mz_opk_drop_cb_i,
    input  wire                             mz_opk_done_valid_i,  // TBM completion handshake
    input  wire                             mz_opk_done_ready_i,
    input  wire [                      5:0] mz_opk_done_job_i,

    // CODE BLOCK WRITTEN
    output wire                             mz_opk_cbw_valid_o,
    input  wire                             mz_opk_cbw_ready_i,
    output wire [                      5:0] mz_opk_cbw_job_o,
    output wire [                      7:0] mz_opk_cbw_cb_o,
    output wire                             mz_opk_cbw_pass_o,
    output wire [                      7:0] mz_opk_cbw_iter_o,
    output wire                             mz_opk_cbw_fallback_o,
    output wire                             mz_opk_cbw_aborted_o,
    output wire [                     23:0] mz_opk_cbw_tbcrc_o,
    output reg                              mz_opk_werr_valid_o,
    output reg  [                      5:0] mz_opk_werr_job_o,

    // COMPLETION RECORDS
    input  wire                             mz_opk_cpl_valid_i,
    output wire                             mz_opk_cpl_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     63:0] mz_opk_cpl_addr_i,  // 64-byte aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      2:0] mz_opk_cpl_queue_i,
    input  wire [                      5:0] mz_opk_cpl_job_i,
    input  wire [                    511:0] mz_opk_cpl_rec_i,
    input  wire [                 XW_W-1:0] mz_opk_cpl_ctx_i,   // CBG context written ahead of the record
    output reg                              mz_opk_cpl_done_valid_o,
    output reg  [                      2:0] mz_opk_cpl_done_queue_o,
    output reg                              mz_opk_cpl_done_err_o,

    // DMA WRITE CLIENT
    output reg                              mz_opk_wrreq_valid_o,
    input  wire                             mz_opk_wrreq_ready_i,
    output reg  [                     63:0] mz_opk_wrreq_addr_o,
    output reg  [                     15:0] mz_opk_wrreq_beats_o,
    output reg  [                      3:0] mz_opk_wrreq_id_o,
    output reg  [                     15:0] mz_opk_wrreq_tag_o,
    output wire                             mz_opk_wr_valid_o,
    input  wire                             mz_opk_wr_ready_i,
    output wire [                    511:0] mz_opk_wr_data_o,
    output wire [                     63:0] mz_opk_wr_strb_o,
    output wire                             mz_opk_wr_last_o,
    input  wire                             mz_opk_wrrsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     15:0] mz_opk_wrrsp_tag_i,  // kind and job or queue only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             mz_opk_wrrsp_err_i,
    input  wire                             mz_opk_enc_wrrsp_valid_i,  // rate matcher output, tag and error shared
    input  wire                             mz_opk_sor_wrrsp_valid_i,  // soft output, tag and error shared
    output wire                             mz_opk_idle_o
);

`include "mz_defs.vh"

  localparam ENG_W = (NUM_ENGINES > 2) ? 2 : 1;
  localparam ENG_SPAN = 1 << ENG_W;
  localparam WB_ENTRIES = 2 * NUM_ENGINES + 4;
  localparam REC_USED = 160;

  // Write tags: kind in bits 15:14, then the job (data, status, context) or the queue (record).
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_STATUS = 2'd1;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam [1:0] KIND_CONTEXT = 2'd3;

  localparam [2:0] BP_IDLE = 3'd0;
  localparam [2:0] BP_SETUP = 3'd1;
  localparam [2:0] BP_STREAM = 3'd2;
  localparam [2:0] BP_RESULT = 3'd3;
  localparam [2:0] BP_STATUS = 3'd4;
  localparam [2:0] BP_WRITTEN = 3'd5;

  localparam [2:0] WS_IDLE = 3'd0;
  localparam [2:0] WS_REQUEST = 3'd1;
  localparam [2:0] WS_BEAT = 3'd2;
  localparam [2:0] WS_DATA = 3'd3;

  // SOFT BLOCKS LEFT PENDING
  // A block with SOFT_EN is left after its hard bits until its result is valid and SOR has
  // issued its last soft-output request. Its job, index and parameters stay on the engine.
  reg  [NUM_ENGINES-1:0] soft_pending_q;
  reg  [NUM_ENGINES-1:0] soft_seen_q;  // sticky SOR done of the engine's block
  reg  [           23:0] soft_crc_q   [0:NUM_ENGINES-1];
  wire [NUM_ENGINES-1:0] soft_return = soft_pending_q & soft_seen_q & mz_opk_res_valid_i;

  // ENGINE INPUTS PADDED
  // Reads by engine number go through copies padded with zeros to every number that ENG_W can
  // form, so that no read passes the end in a build of one or three engines.
  wire [   ENG_SPAN-1:0] hb_valid_all;
  wire [ENG_SPAN*128-1:0] hb_data_all;
  wire [ ENG_SPAN*8-1:0] hb_nbits_all;
  wire [   ENG_SPAN-1:0] hb_last_all;
  wire [   ENG_SPAN-1:0] res_valid_all;
  wire [   ENG_SPAN-1:0] res_pass_all;
  wire [   ENG_SPAN-1:0] res_crc_ok_all;
  wire [   ENG_SPAN-1:0] res_syn_zero_all;
  wire [   ENG_SPAN-1:0] res_fallback_all;
  wire [   ENG_SPAN-1:0] res_aborted_all;
  wire [ ENG_SPAN*8-1:0] res_iter_all;
  wire [ ENG_SPAN*8-1:0] res_ed_iter_all;
  wire [ENG_SPAN*24-1:0] res_crc_all;
  wire [ENG_SPAN*32-1:0] res_app_writes_all;
  wire [ENG_SPAN*32-1:0] res_decided_sum_all;
  wire [ ENG_SPAN*6-1:0] eng_job_all;
  wire [ ENG_SPAN*8-1:0] eng_cb_all;
  wire [ENG_SPAN*CBP_W-1:0] eng_prm_all;
  wire [   ENG_SPAN-1:0] soft_return_all;
  wire [   ENG_SPAN-1:0] soft_seen_all;
  wire [ENG_SPAN*24-1:0] soft_crc_all;

  genvar span;

  generate
    for (span = 0; span < ENG_SPAN; span = span + 1) begin : g_span
      if (span < NUM_ENGINES) begin : g_present
        assign hb_valid_all[span]                 = mz_opk_hb_valid_i[span];
        assign hb_data_all[span*128+:128]         = mz_opk_hb_data_i[span*128+:128];
        assign hb_nbits_all[span*8+:8]            = mz_opk_hb_nbits_i[span*8+:8];
        assign hb_last_all[span]                  = mz_opk_hb_last_i[span];
        assign res_valid_all[span]                = mz_opk_res_valid_i[span];
        assign res_pass_all[span]                 = mz_opk_res_pass_i[span];
        assign res_crc_ok_all[span]               = mz_opk_res_crc_ok_i[span];
        assign res_syn_zero_all[span]             = mz_opk_res_syn_zero_i[span];
        assign res_fallback_all[span]             = mz_opk_res_fallback_i[span];
        assign res_aborted_all[span]              = mz_opk_res_aborted_i[span];
        assign res_iter_all[span*8+:8]            = mz_opk_res_iter_i[span*8+:8];
        assign res_ed_iter_all[span*8+:8]         = mz_opk_res_ed_iter_i[span*8+:8];
        assign res_crc_all[span*24+:24]           = mz_opk_res_crc_i[span*24+:24];
        assign res_app_writes_all[span*32+:32]    = mz_opk_res_app_writes_i[span*32+:32];
        assign res_decided_sum_all[span*32+:32]   = mz_opk_res_decided_sum_i[span*32+:32];
        assign eng_job_all[span*6+:6]             = mz_opk_eng_job_i[span*6+:6];
        assign eng_cb_all[span*8+:8]              = mz_opk_eng_cb_i[span*8+:8];
        assign eng_prm_all[span*CBP_W+:CBP_W]     = mz_opk_eng_prm_i[span*CBP_W+:CBP_W];
        assign soft_return_all[span]              = soft_return[span];
        assign soft_seen_all[span]                = soft_seen_q[span];
        assign soft_crc_all[span*24+:24]          = soft_crc_q[span];
      end else begin : g_none
        assign hb_valid_all[span]                 = 1'b0;
        assign hb_data_all[span*128+:128]         = 128'd0;
        assign hb_nbits_all[span*8+:8]            = 8'd0;
        assign hb_last_all[span]                  = 1'b0;
        assign res_valid_all[span]                = 1'b0;
        assign res_pass_all[span]                 = 1'b0;
        assign res_crc_ok_all[span]               = 1'b0;
        assign res_syn_zero_all[span]             = 1'b0;
        assign res_fallback_all[span]             = 1'b0;
        assign res_aborted_all[span]              = 1'b0;
        assign res_iter_all[span*8+:8]            = 8'd0;
        assign res_ed_iter_all[span*8+:8]         = 8'd0;
        assign res_crc_all[span*24+:24]           = 24'd0;
        assign res_app_writes_all[span*32+:32]    = 32'd0;
        assign res_decided_sum_all[span*32+:32]   = 32'd0;
        assign eng_job_all[span*6+:6]             = 6'd0;
        assign eng_cb_all[span*8+:8]              = 8'd0;
        assign eng_prm_all[span*CBP_W+:CBP_W]     = {CBP_W{1'b0}};
        assign soft_return_all[span]              = 1'b0;
        assign soft_seen_all[span]                = 1'b0;
        assign soft_crc_all[span*24+:24]          = 24'd0;
      end
    end
  endgenerate

  // ENGINE CHOICE
  // A block is taken from the engine whose block has the lowest queue, then the lowest engine.
  wire [NUM_ENGINES-1:0] candidate = mz_opk_hb_valid_i | (mz_opk_res_valid_i & mz_opk_res_aborted_i) |
      soft_return;
  reg  [      ENG_W-1:0] chosen;
  reg                    chosen_valid;
  reg  [            3:0] best_key;

  integer engine;

  always @(*) begin
    chosen       = {ENG_W{1'b0}};
    chosen_valid = 1'b0;
    best_key     = 4'hF;
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      if (candidate[engine] && ({1'b0, mz_opk_eng_job_i[engine*6+3+:3]} < best_key)) begin
        chosen       = engine[ENG_W-1:0];
        chosen_valid = 1'b1;
        best_key     = {1'b0, mz_opk_eng_job_i[engine*6+3+:3]};
      end
    end
  end

  // BLOCK STATE
  reg  [            2:0] block_state_q;
  reg  [      ENG_W-1:0] block_engine_q;
  reg                    block_stream_q;  // the engine streams hard bits for this block
  reg  [            5:0] block_job_q;
  reg  [            7:0] block_cb_q;
  reg  [           63:0] block_out_addr_q;
  reg  [           63:4] block_cbs_addr_q;
  reg  [           12:0] block_bytes_q;
  reg  [           15:0] block_segment_q;
  reg  [            7:0] block_c_q;
  reg  [            1:0] block_tb_sel_q;
  reg  [           15:0] block_beats_q;
  reg                    data_pending_q;  // data request not issued yet
  reg                    data_done_q;     // every data beat handed over
  reg                    block_soft_q;    // the status record waits for the soft output
  reg                    block_return_q;  // back for the status record of a pending block
  reg                    cbw_pass_q;
  reg  [            7:0] cbw_iter_q;
  reg                    cbw_fallback_q;
  reg                    cbw_aborted_q;
  reg  [           23:0] cbw_tbcrc_q;

  // OPK takes only the addresses and sizes from the block's parameters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      CBP_W-1:0] chosen_prm = eng_prm_all[chosen*CBP_W+:CBP_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            2:0] block_queue = block_job_q[5:3];
    /* verilator lint_off UNUSEDSIGNAL */
  wire [           13:0] block_end = {8'd0, block_out_addr_q[5:0]} + {1'b0, block_bytes_q} + 14'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            7:0] block_beats = block_end[13:6];

  // engine signals of the locked block
  wire                   res_valid = res_valid_all[block_engine_q];
  wire                   res_pass = res_pass_all[block_engine_q];
  wire                   res_crc_ok = res_crc_ok_all[block_engine_q];
  wire                   res_syn_zero = res_syn_zero_all[block_engine_q];
  wire                   res_fallback = res_fallback_all[block_engine_q];
  wire                   res_aborted = res_aborted_all[block_engine_q];
  wire [            7:0] res_iter = res_iter_all[block_engine_q*8+:8];
  wire [            7:0] res_ed_iter = res_ed_iter_all[block_engine_q*8+:8];
  wire [           23:0] res_crc = res_crc_all[block_engine_q*24+:24];
  wire [           31:0] res_app_writes = res_app_writes_all[block_engine_q*32+:32];
  wire [           31:0] res_decided_sum = res_decided_sum_all[block_engine_q*32+:32];

  // PACKER
  wire                   pack_in_ready;
  wire                   pack_out_valid;
  wire                   pack_out_ready;
  wire [          511:0] pack_out_data;
  wire [           63:0] pack_out_strb;
  wire                   pack_out_last;
  wire                   pack_done;
  wire [           23:0] pack_crc;
  wire                   pack_idle;
  wire                   streaming = (block_state_q == BP_STREAM) && block_stream_q;

  mz_opk_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_opk_pack_start_i    ((block_state_q == BP_SETUP) && block_stream_q),
      .mz_opk_pack_offset_i   (block_out_addr_q[5:0]),
      .mz_opk_pack_bytes_i    (block_bytes_q),
      .mz_opk_pack_seg_i      (block_segment_q),
      .mz_opk_pack_sel_i      (block_tb_sel_q),
      .mz_opk_pack_in_valid_i (streaming && hb_valid_all[block_engine_q]),
      .mz_opk_pack_in_ready_o (pack_in_ready),
      .mz_opk_pack_in_data_i  (hb_data_all[block_engine_q*128+:128]),
      .mz_opk_pack_in_nbits_i (hb_nbits_all[block_engine_q*8+:8]),
      .mz_opk_pack_in_last_i  (hb_last_all[block_engine_q]),
      .mz_opk_pack_out_valid_o(pack_out_valid),
      .mz_opk_pack_out_ready_i(pack_out_ready),
      .mz_opk_pack_out_data_o (pack_out_data),
      .mz_opk_pack_out_strb_o (pack_out_strb),
      .mz_opk_pack_out_last_o (pack_out_last),
      .mz_opk_pack_done_o     (pack_done),
      .mz_opk_pack_crc_o      (pack_crc),
      .mz_opk_pack_idle_o     (pack_idle)
  );

  genvar lane;

  generate
    for (lane = 0; lane < NUM_ENGINES; lane = lane + 1) begin : g_engine
      assign mz_opk_hb_ready_o[lane] = streaming && (block_engine_q == lane) && pack_in_ready;
    end
  endgenerate

  // HARQ WRITE-BACK RESULTS
  wire wb_found;
  wire wb_rd_err;
  wire wb_wr_err;
  wire wb_full_unused;
  wire status_beat_fire;

  mz_opk_wbt #(
      .ENTRIES(WB_ENTRIES)
  ) u_wbt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_opk_wbt_wb_valid_i  (mz_opk_wb_valid_i),
      .mz_opk_wbt_wb_job_i    (mz_opk_wb_job_i),
      .mz_opk_wbt_wb_cb_i     (mz_opk_wb_cb_i),
      .mz_opk_wbt_wb_rd_err_i (mz_opk_wb_rd_err_i),
      .mz_opk_wbt_wb_wr_err_i (mz_opk_wb_wr_err_i),
      .mz_opk_wbt_find_job_i  (block_job_q),
      .mz_opk_wbt_find_cb_i   (block_cb_q),
      .mz_opk_wbt_found_o     (wb_found),
      .mz_opk_wbt_rd_err_o    (wb_rd_err),
      .mz_opk_wbt_wr_err_o    (wb_wr_err),
      .mz_opk_wbt_take_i      (status_beat_fire),
      .mz_opk_wbt_drop_valid_i(mz_opk_drop_valid_i),
      .mz_opk_wbt_drop_job_i  (mz_opk_drop_job_i),
      .mz_opk_wbt_drop_cb_i   (mz_opk_drop_cb_i),
      .mz_opk_wbt_done_valid_i(mz_opk_done_valid_i && mz_opk_done_ready_i),
      .mz_opk_wbt_done_job_i  (mz_opk_done_job_i),
      .mz_opk_wbt_full_o      (wb_full_unused)
  );

  // CB STATUS RECORD
  reg [127:0] status_record;

  always @(*) begin
    status_record                       = 128'd0;
    status_record[MZ_S_PASS]            = res_pass;
    status_record[MZ_S_CRC_OK]          = res_crc_ok;
    status_record[MZ_S_SYN_ZERO]        = res_syn_zero;
    status_record[MZ_S_FALLBACK]        = res_fallback;
    status_record[MZ_S_HARQ_RD_ERR]     = wb_rd_err;
    status_record[MZ_S_HARQ_WR_ERR]     = wb_wr_err;
    status_record[MZ_S_ITER+:8]         = res_iter;
    status_record[MZ_S_CB_INDEX+:16]    = {8'd0, block_cb_q};
    status_record[MZ_S_DECIDED_SUM+:32] = res_decided_sum;
    status_record[MZ_S_APP_WRITES+:32]  = res_app_writes;
    status_record[MZ_S_CB_CRC+:24]      = res_crc;
    status_record[MZ_S_ED_ITER+:8]      = res_ed_iter;
  end

  // Results are final once the data beats are handed over and the CRC has taken the last bits.
  wire result_ready = (block_state_q == BP_RESULT) && data_done_q && pack_done && res_valid;
  wire skip_status = result_ready && res_aborted;
  wire soft_done = soft_seen_all[block_engine_q];
  wire soft_ready = !block_soft_q || soft_done;
  wire status_ready = result_ready && !res_aborted && wb_found && soft_ready;
  wire soft_leave = (block_state_q == BP_RESULT) && data_done_q && pack_done && block_soft_q &&
      !(res_valid && (res_aborted || soft_done));

  // WRITER STATE
  reg  [            2:0] write_state_q;
  reg  [            2:0] write_next_q;
  reg  [            1:0] write_kind_q;
  reg  [          511:0] beat_data_q;
  reg  [           63:0] beat_strb_q;

  // COMPLETION RECORDS IN FLIGHT, ONE PER QUEUE
  reg  [MZ_NUM_QUEUES-1:0] record_valid_q;
  reg  [MZ_NUM_QUEUES-1:0] record_rewrite_q;   // a rewrite with status 4 is due
  reg  [MZ_NUM_QUEUES-1:0] record_rewritten_q;
  reg  [             5:0] record_job_q      [0:MZ_NUM_QUEUES-1];
  reg  [            63:0] record_addr_q     [0:MZ_NUM_QUEUES-1];
  reg  [    REC_USED-1:0] record_data_q     [0:MZ_NUM_QUEUES-1];

  wire [MZ_NUM_QUEUES-1:0] rewrite_first = record_rewrite_q & (~record_rewrite_q + 1'b1);
  reg  [             2:0] rewrite_queue;

  integer queue_index;

  always @(*) begin
    rewrite_queue = 3'd0;
    for (queue_index = 0; queue_index < MZ_NUM_QUEUES; queue_index = queue_index + 1) begin
      if (rewrite_first[queue_index]) begin
        rewrite_queue = queue_index[2:0];
      end
    end
  end

  // CBG CONTEXTS
  // A record offered with a context writes the context first, on the queue's ID, and the record
  // follows it at once. The context is kept with the carried groups emptied for a rewrite.
  wire                   context_en = mz_opk_cpl_ctx_i[MZ_XW_EN];
  wire [          63:6] context_addr = mz_opk_cpl_ctx_i[MZ_XW_ADDR+6+:58];
  wire [  MZ_X_USED-1:0] context_record = mz_opk_cpl_ctx_i[MZ_XW_REC+:MZ_X_USED];
  reg                    follow_q;          // the record follows the context beat in flight
  reg                    follow_rewrite_q;
  reg  [            2:0] follow_queue_q;
  wire [            2:0] record_select = follow_q ? follow_queue_q : rewrite_queue;
  wire                   kept_valid;
  wire [           63:0] kept_addr;
  wire [  MZ_X_USED-1:0] kept_data;
  wire [            7:0] kept_carried;

  wire                   write_idle = (write_state_q == WS_IDLE);
  wire                   pick_rewrite = write_idle && (|record_rewrite_q);
  wire                   pick_record = write_idle && !pick_rewrite && mz_opk_cpl_valid_i;

  mz_opk_ctx #(
      .XW_W(XW_W)
  ) u_ctx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_opk_ctx_take_i      (pick_record),
      .mz_opk_ctx_take_queue_i(mz_opk_cpl_queue_i),
      .mz_opk_ctx_take_ctx_i  (mz_opk_cpl_ctx_i),
      .mz_opk_ctx_queue_i     (record_select),
      .mz_opk_ctx_valid_o     (kept_valid),
      .mz_opk_ctx_addr_o      (kept_addr),
      .mz_opk_ctx_data_o      (kept_data),
      .mz_opk_ctx_carried_o   (kept_carried)
  );

  wire                   pick_status = write_idle && !pick_rewrite && !mz_opk_cpl_valid_i &&
      status_ready;
  wire                   pick_data = write_idle && !pick_rewrite && !mz_opk_cpl_valid_i &&
      !status_ready && data_pending_q;
  wire                   beat_fire = mz_opk_wr_valid_o && mz_opk_wr_ready_i;

  assign mz_opk_cpl_ready_o = pick_record;
  assign status_beat_fire = beat_fire && (write_state_q == WS_BEAT) &&
      (write_kind_q == KIND_STATUS);

  // rewritten record: status 4, the data write error flag and the carried groups unacknowledged
  wire [REC_USED-1:0] selected_record = record_data_q[record_select];
  reg  [REC_USED-1:0] rewrite_record;

  always @(*) begin
    rewrite_record                       = selected_record;
    rewrite_record[MZ_C_STATUS+:8]       = MZ_ST_WRITE_ERR;
    rewrite_record[MZ_C_DATA_WR_ERR]     = 1'b1;
    rewrite_record[MZ_C_CBG_ACK+:8]      = selected_record[MZ_C_CBG_ACK+:8] & ~kept_carried;
  end

  wire [REC_USED-1:0] follow_record = follow_rewrite_q ? rewrite_record : selected_record;

  // WRITE REQUEST SELECT
  // Every request kind loads the writer through these fields, and the record that follows a context
  // beat takes the defaults. That record is loaded while a beat fires, which no pick of the idle
  // writer can meet.
  wire         follow_load = beat_fire && mz_opk_wr_last_o && follow_q;
  wire         load_valid = follow_load || pick_rewrite || pick_record || pick_status || pick_data;
  reg  [  1:0] load_kind;
  reg  [ 63:0] load_addr;
  reg  [ 15:0] load_beats;
  reg  [  2:0] load_queue;  // DMA ID
  reg  [  5:0] load_owner;  // job, or queue of a record, in the tag
  reg  [511:0] load_data;   // single beat, not loaded for hard bits
  reg  [ 63:0] load_strb;

  always @(*) begin
    load_kind  = KIND_RECORD;
    load_addr  = record_addr_q[follow_queue_q];
    load_beats = 16'd1;
    load_queue = follow_queue_q;
    load_owner = {3'd0, follow_queue_q};
    load_data  = {{(512 - REC_USED) {1'b0}}, follow_record};
    load_strb  = {64{1'b1}};
    if (pick_rewrite && kept_valid) begin
      load_kind  = KIND_CONTEXT;
      load_addr  = kept_addr;
      load_queue = rewrite_queue;
      load_owner = record_job_q[rewrite_queue];
      load_data  = {{(512 - MZ_X_USED) {1'b0}}, kept_data};
    end else if (pick_rewrite) begin
      load_addr  = record_addr_q[rewrite_queue];
      load_queue = rewrite_queue;
      load_owner = {3'd0, rewrite_queue};
      load_data  = {{(512 - REC_USED) {1'b0}}, rewrite_record};
    end else if (pick_record && context_en) begin
      load_kind  = KIND_CONTEXT;
      load_addr  = {context_addr, 6'd0};
      load_queue = mz_opk_cpl_queue_i;
      load_owner = mz_opk_cpl_job_i;
      load_data  = {{(512 - MZ_X_USED) {1'b0}}, context_record};
    end else if (pick_record) begin
      load_addr  = {mz_opk_cpl_addr_i[63:6], 6'd0};
      load_queue = mz_opk_cpl_queue_i;
      load_owner = {3'd0, mz_opk_cpl_queue_i};
      load_data  = mz_opk_cpl_rec_i;
    end else if (pick_status) begin
      load_kind  = KIND_STATUS;
      load_addr  = {block_cbs_addr_q[63:6], 6'd0};
      load_queue = block_queue;
      load_owner = block_job_q;
      load_data  = {384'd0, status_record} << {block_cbs_addr_q[5:4], 7'd0};
      load_strb  = {48'd0, 16'hFFFF} << {block_cbs_addr_q[5:4], 4'd0};
    end else if (pick_data) begin
      load_kind  = KIND_DATA;
      load_addr  = {block_out_addr_q[63:6], 6'd0};
      load_beats = block_beats_q;
      load_queue = block_queue;
      load_owner = block_job_q;
    end
  end

  // WRITER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q        <= WS_IDLE;
      write_next_q         <= WS_IDLE;
      write_kind_q         <= KIND_DATA;
      beat_data_q          <= 512'd0;
      beat_strb_q          <= 64'd0;
      mz_opk_wrreq_valid_o <= 1'b0;
      mz_opk_wrreq_addr_o  <= 64'd0;
      mz_opk_wrreq_beats_o <= 16'd0;
      mz_opk_wrreq_id_o    <= 4'd0;
      mz_opk_wrreq_tag_o   <= 16'd0;
      follow_q             <= 1'b0;
      follow_rewrite_q     <= 1'b0;
      follow_queue_q       <= 3'd0;
    end else begin
      if (load_valid) begin
        mz_opk_wrreq_valid_o <= 1'b1;
        mz_opk_wrreq_addr_o  <= load_addr;
        mz_opk_wrreq_beats_o <= load_beats;
        mz_opk_wrreq_id_o    <= {1'b0, load_queue};
        mz_opk_wrreq_tag_o   <= {load_kind, 8'd0, load_owner};
        write_kind_q         <= load_kind;
        write_next_q         <= (load_kind == KIND_DATA) ? WS_DATA : WS_BEAT;
        write_state_q        <= WS_REQUEST;
        if (load_kind != KIND_DATA) begin
          beat_data_q <= load_data;
          beat_strb_q <= load_strb;
        end
      end else if ((write_state_q == WS_REQUEST) && mz_opk_wrreq_ready_i) begin
        mz_opk_wrreq_valid_o <= 1'b0;
        write_state_q        <= write_next_q;
      end else if (beat_fire && mz_opk_wr_last_o) begin
        write_state_q <= WS_IDLE;
      end

      // record behind its context
      if (load_valid && (load_kind == KIND_CONTEXT)) begin
        follow_q         <= 1'b1;
        follow_rewrite_q <= pick_rewrite;
        follow_queue_q   <= load_queue;
      end else if (follow_load) begin
        follow_q <= 1'b0;
      end
    end
  end

  assign pack_out_ready   = (write_state_q == WS_DATA) && mz_opk_wr_ready_i;
  assign mz_opk_wr_valid_o = (write_state_q == WS_BEAT) ||
      ((write_state_q == WS_DATA) && pack_out_valid);
  assign mz_opk_wr_data_o = (write_state_q == WS_DATA) ? pack_out_data : beat_data_q;
  assign mz_opk_wr_strb_o = (write_state_q == WS_DATA) ? pack_out_strb : beat_strb_q;
  assign mz_opk_wr_last_o = (write_state_q == WS_DATA) ? pack_out_last : 1'b1;

  // BLOCK SEQUENCE
  wire cbw_fire = mz_opk_cbw_valid_o && mz_opk_cbw_ready_i;
  wire data_last_fire = beat_fire && (write_state_q == WS_DATA) && pack_out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_state_q    <= BP_IDLE;
      block_engine_q   <= {ENG_W{1'b0}};
      block_stream_q   <= 1'b0;
      block_job_q      <= 6'd0;
      block_cb_q       <= 8'd0;
      block_out_addr_q <= 64'd0;
      block_cbs_addr_q <= 60'd0;
      block_bytes_q    <= 13'd0;
      block_segment_q  <= 16'd0;
      block_c_q        <= 8'd0;
      block_tb_sel_q   <= 2'd0;
      block_beats_q    <= 16'd0;
      data_pending_q   <= 1'b0;
      data_done_q      <= 1'b0;
      block_soft_q     <= 1'b0;
      block_return_q   <= 1'b0;
      cbw_pass_q       <= 1'b0;
      cbw_iter_q       <= 8'd0;
      cbw_fallback_q   <= 1'b0;
      cbw_aborted_q    <= 1'b0;
      cbw_tbcrc_q      <= 24'd0;
    end else begin
      case (block_state_q)
        BP_IDLE: begin
          if (chosen_valid) begin
            block_engine_q   <= chosen;
            block_stream_q   <= hb_valid_all[chosen] && !soft_return_all[chosen];
            block_job_q      <= eng_job_all[chosen*6+:6];
            block_cb_q       <= eng_cb_all[chosen*8+:8];
            block_out_addr_q <= chosen_prm[MZ_P_OUT_ADDR+:64];
            block_cbs_addr_q <= chosen_prm[MZ_P_CBS_ADDR+4+:60];
            block_bytes_q    <= chosen_prm[MZ_P_PAYLOAD_BITS+3+:13];
            block_segment_q  <= chosen_prm[MZ_P_SEG_BITS+:16];
            block_c_q        <= chosen_prm[MZ_P_C+:8];
            block_tb_sel_q   <= chosen_prm[MZ_P_TB_CRC_SEL+:2];
            block_soft_q     <= chosen_prm[MZ_P_SOFT_EN];
            block_return_q   <= soft_return_all[chosen];
            block_state_q    <= BP_SETUP;
          end
        end
        BP_SETUP: begin
          block_beats_q  <= {8'd0, block_beats};
          data_pending_q <= block_stream_q && (block_bytes_q != 13'd0);
          data_done_q    <= !(block_stream_q && (block_bytes_q != 13'd0));
          block_state_q  <= BP_STREAM;
        end
        BP_STREAM: begin
          if (!block_stream_q || (pack_done && !data_pending_q)) begin
            block_state_q <= BP_RESULT;
          end
        end
        BP_RESULT: begin
          if (soft_leave) begin
            block_state_q <= BP_IDLE;
          end else if (skip_status) begin
            cbw_pass_q     <= 1'b0;
            cbw_iter_q     <= res_iter;
            cbw_fallback_q <= res_fallback;
            cbw_aborted_q  <= 1'b1;
            cbw_tbcrc_q    <= 24'd0;
            block_state_q  <= BP_WRITTEN;
          end else if (pick_status) begin
            block_state_q <= BP_STATUS;
          end
        end
        BP_STATUS: begin
          if (status_beat_fire) begin
            cbw_pass_q     <= res_pass;
            cbw_iter_q     <= res_iter;
            cbw_fallback_q <= res_fallback;
            cbw_aborted_q  <= 1'b0;
            cbw_tbcrc_q    <= (block_c_q == 8'd1) ? res_crc :
                block_return_q ? soft_crc_all[block_engine_q*24+:24] : pack_crc;
            block_state_q  <= BP_WRITTEN;
          end
        end
        default: begin
          if (cbw_fire) begin
            block_state_q <= BP_IDLE;
          end
        end
      endcase
      if (pick_data) begin
        data_pending_q <= 1'b0;
      end
      if (data_last_fire) begin
        data_done_q <= 1'b1;
      end
    end
  end

  // PENDING STATE PER ENGINE
  // A returning block skips the stream, so its data counts as done. The done pulse of a block can
  // come before OPK takes its hard bits, but always before its result is taken, so the sticky
  // flag is cleared at the result and holds one block's pulse.
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_pending_q <= {NUM_ENGINES{1'b0}};
      soft_seen_q    <= {NUM_ENGINES{1'b0}};
      for (slot = 0; slot < NUM_ENGINES; slot = slot + 1) begin
        soft_crc_q[slot] <= 24'd0;
      end
    end else begin
      if (soft_leave) begin
        soft_pending_q[block_engine_q] <= 1'b1;
        soft_crc_q[block_engine_q]     <= pack_crc;
      end
      if ((block_state_q == BP_IDLE) && chosen_valid && soft_return_all[chosen]) begin
        soft_pending_q[chosen] <= 1'b0;
      end
      for (slot = 0; slot < NUM_ENGINES; slot = slot + 1) begin
        if (mz_opk_res_valid_i[slot] && mz_opk_res_ready_o[slot]) begin
          soft_seen_q[slot]    <= 1'b0;
          soft_pending_q[slot] <= 1'b0;
        end else if (mz_opk_sor_done_i[slot]) begin
          soft_seen_q[slot] <= 1'b1;
        end
      end
    end
  end

  generate
    for (lane = 0; lane < NUM_ENGINES; lane = lane + 1) begin : g_result
      assign mz_opk_res_ready_o[lane] = (block_engine_q == lane) &&
          (skip_status || status_beat_fire);
    end
  endgenerate

  assign mz_opk_cbw_valid_o    = (block_state_q == BP_WRITTEN);
  assign mz_opk_cbw_job_o      = block_job_q;
  assign mz_opk_cbw_cb_o       = block_cb_q;
  assign mz_opk_cbw_pass_o     = cbw_pass_q;
  assign mz_opk_cbw_iter_o     = cbw_iter_q;
  assign mz_opk_cbw_fallback_o = cbw_fallback_q;
  assign mz_opk_cbw_aborted_o  = cbw_aborted_q;
  assign mz_opk_cbw_tbcrc_o    = cbw_tbcrc_q;

  // WRITE RESPONSES
  // Data, status, context, encoder output and soft output errors mark the job. A record's response follows every
  // response of its job on the same ID, so the mark is complete when the record's response arrives.
  reg  [63:0] job_error_q;
  wire [ 1:0] rsp_kind = mz_opk_wrrsp_tag_i[15:14];
  wire [ 5:0] rsp_job = mz_opk_wrrsp_tag_i[5:0];
  wire [ 2:0] rsp_queue = mz_opk_wrrsp_tag_i[2:0];
  wire        rsp_block = (mz_opk_wrrsp_valid_i && (rsp_kind != KIND_RECORD)) ||
      mz_opk_enc_wrrsp_valid_i || mz_opk_sor_wrrsp_valid_i;
  wire        rsp_record = mz_opk_wrrsp_valid_i && (rsp_kind == KIND_RECORD);
  wire [ 5:0] rsp_record_job = record_job_q[rsp_queue];
  wire        rsp_rewrite = rsp_record && !mz_opk_wrrsp_err_i &&
      job_error_q[rsp_record_job] && !record_rewritten_q[rsp_queue];
  wire        rsp_finish = rsp_record && !rsp_rewrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_error_q             <= 64'd0;
      mz_opk_werr_valid_o     <= 1'b0;
      mz_opk_werr_job_o       <= 6'd0;
      mz_opk_cpl_done_valid_o <= 1'b0;
      mz_opk_cpl_done_queue_o <= 3'd0;
      mz_opk_cpl_done_err_o   <= 1'b0;
    end else begin
      mz_opk_werr_valid_o     <= rsp_block && mz_opk_wrrsp_err_i;
      mz_opk_cpl_done_valid_o <= rsp_finish;
      if (rsp_block && mz_opk_wrrsp_err_i) begin
        mz_opk_werr_job_o         <= rsp_job;
        job_error_q[rsp_job]      <= 1'b1;
      end
      if (rsp_finish) begin
        mz_opk_cpl_done_queue_o        <= rsp_queue;
        mz_opk_cpl_done_err_o          <= mz_opk_wrrsp_err_i;
        job_error_q[rsp_record_job]    <= 1'b0;
      end
    end
  end

  genvar queue;

  generate
    for (queue = 0; queue < MZ_NUM_QUEUES; queue = queue + 1) begin : g_record
      wire take = pick_record && (mz_opk_cpl_queue_i == queue);
      wire done = rsp_finish && (rsp_queue == queue);
      wire rewrite = rsp_rewrite && (rsp_queue == queue);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          record_valid_q[queue]     <= 1'b0;
          record_rewrite_q[queue]   <= 1'b0;
          record_rewritten_q[queue] <= 1'b0;
          record_job_q[queue]       <= 6'd0;
          record_addr_q[queue]      <= 64'd0;
          record_data_q[queue]      <= {REC_USED{1'b0}};
        end else begin
          if (take) begin
            record_valid_q[queue]     <= 1'b1;
            record_rewritten_q[queue] <= 1'b0;
            record_job_q[queue]       <= mz_opk_cpl_job_i;
            record_addr_q[queue]      <= {mz_opk_cpl_addr_i[63:6], 6'd0};
            record_data_q[queue]      <= mz_opk_cpl_rec_i[REC_USED-1:0];
          end
          if (rewrite) begin
            record_rewrite_q[queue]   <= 1'b1;
            record_rewritten_q[queue] <= 1'b1;
          end
          if (pick_rewrite && (rewrite_queue == queue)) begin
            record_rewrite_q[queue] <= 1'b0;
          end
          if (done) begin
            record_valid_q[queue] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign mz_opk_idle_o = (block_state_q == BP_IDLE) && !(|soft_pending_q) && write_idle && pack_idle &&
      !(|record_valid_q) && !mz_opk_wrreq_valid_o && !mz_opk_cpl_done_valid_o;

endmodule
