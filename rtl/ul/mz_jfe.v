// Job front end: registers, descriptor fetch, job table and completion order per queue.
module mz_jfe #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter LLR_W = 8,
    parameter HARQ_W = 8,
    parameter JOBS_PER_QUEUE = 4,
    parameter CTX_W = 320,  // MZ_X_USED, never overridden
    parameter XW_W = 393    // MZ_XW_W, never overridden
) (
    input  wire         clk,
    input  wire         rst_n,

    // AXI4-LITE SLAVE
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 11:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 11:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire [  7:0] irq,

    // DESCRIPTOR FETCH (DMA READ CLIENT 0)
    output reg          mz_jfe_rdreq_valid_o,
    input  wire         mz_jfe_rdreq_ready_i,
    output reg  [ 63:0] mz_jfe_rdreq_addr_o,
    output wire [ 15:0] mz_jfe_rdreq_beats_o,
    output wire         mz_jfe_rdreq_first_o,
    input  wire         mz_jfe_rd_valid_i,
    output wire         mz_jfe_rd_ready_o,
    input  wire [511:0] mz_jfe_rd_data_i,
    input  wire         mz_jfe_rd_err_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         mz_jfe_rd_last_i,  // every request is one beat
    /* verilator lint_on UNUSEDSIGNAL */

    // JOB EVENTS
    output reg          mz_jfe_job_valid_o,
    output reg  [  5:0] mz_jfe_job_id_o,
    output reg  [  7:0] mz_jfe_job_err_o,
    output reg  [511:0] mz_jfe_job_desc_o,
    output reg  [  7:0] mz_jfe_job_sched_o,
    output wire [  7:0] mz_jfe_abort_o,
    output wire         mz_jfe_stop_o,
    output wire         mz_jfe_discard_o,
    output wire         mz_jfe_drain_clear_o,
    output wire [  2:0] mz_jfe_drain_index_o,

    // CBG CONTEXT READ (TBM)
    output reg              mz_jfe_ctx_valid_o,
    output reg  [      5:0] mz_jfe_ctx_job_o,
    output reg              mz_jfe_ctx_err_o,
    output reg  [CTX_W-1:0] mz_jfe_ctx_rec_o,

    // JOB DONE (TBM)
    input  wire         mz_jfe_done_valid_i,
    output wire         mz_jfe_done_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  5:0] mz_jfe_done_job_i,  // slot bits above the table size are zero
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [511:0] mz_jfe_done_rec_i,  // bits above ITER_SUM are reserved
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ XW_W-1:0] mz_jfe_done_ctx_i,

    // ENCODE JOB DONE (RMT)
    input  wire         mz_jfe_enc_done_valid_i,
    output wire         mz_jfe_enc_done_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  5:0] mz_jfe_enc_done_job_i,
    input  wire [511:0] mz_jfe_enc_done_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // COMPLETION RECORDS (OPK)
    output reg          mz_jfe_cpl_valid_o,
    input  wire         mz_jfe_cpl_ready_i,
    output reg  [ 63:0] mz_jfe_cpl_addr_o,
    output reg  [  2:0] mz_jfe_cpl_queue_o,
    output reg  [  5:0] mz_jfe_cpl_job_o,
    output wire [511:0] mz_jfe_cpl_rec_o,
    output reg  [ XW_W-1:0] mz_jfe_cpl_ctx_o,
    input  wire         mz_jfe_cpl_done_valid_i,
    input  wire [  2:0] mz_jfe_cpl_done_queue_i,
    input  wire         mz_jfe_cpl_done_err_i,

    // DISPATCHER STATUS
    input  wire [  7:0] mz_jfe_drain_valid_i,
    input  wire [ 63:0] mz_jfe_drain_tag_i,
    input  wire [127:0] mz_jfe_drain_count_i,
    input  wire         mz_jfe_held_i,
    input  wire [  7:0] mz_jfe_held_tag_i,
    input  wire         mz_jfe_closed_i,

    // EVENTS FOR COUNTERS AND ERR
    input  wire         mz_jfe_cbw_valid_i,     // a code-block written event was taken
    input  wire         mz_jfe_cbw_pass_i,
    input  wire         mz_jfe_cbw_aborted_i,
    input  wire         mz_jfe_wb_valid_i,
    input  wire         mz_jfe_wb_rd_err_i,
    input  wire         mz_jfe_wb_wr_err_i,
    input  wire         mz_jfe_werr_valid_i,
    input  wire [  1:0] mz_jfe_axi_err_i,       // pulse per error response, read and write

    // UNITS EMPTY
    input  wire         mz_jfe_dma_idle_i,
    input  wire         mz_jfe_dsp_idle_i,
    input  wire         mz_jfe_rrc_idle_i,
    input  wire         mz_jfe_hcb_idle_i,
    input  wire         mz_jfe_tbm_idle_i,
    input  wire         mz_jfe_opk_idle_i,
    input  wire         mz_jfe_eng_idle_i,
    input  wire         mz_jfe_enc_idle_i,
    input  wire         mz_jfe_rmt_idle_i
);

`include "mz_defs.vh"

  localparam NQ = MZ_NUM_QUEUES;
  localparam SLOT_W = (JOBS_PER_QUEUE <= 2) ? 1 : (JOBS_PER_QUEUE <= 4) ? 2 : 3;
  localparam NUM_SLOTS = NQ << SLOT_W;
  localparam INDEX_W = 3 + SLOT_W;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] SLOTS_PER_QUEUE = JOBS_PER_QUEUE[COUNT_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = JOBS_PER_QUEUE[SLOT_W-1:0] - 1'b1;
  localparam FETCH_DEPTH = 4;
  localparam FETCH_W = 1 + 3 + SLOT_W + 16;  // {context read, queue, slot, ring index}
  localparam FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam CTX_DEPTH = 8;  // covers the FETCH_DEPTH + 1 jobs that can pass while reads wait
  localparam CTX_REQ_W = 3 + SLOT_W + 64;
  localparam REC_W = 8 + 96;  // status and record bits 159:64
  localparam RAM_W = REC_W + XW_W;  // the context to write sits above the record

  function [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  function [5:0] job_id;
    input [2:0] queue_number;
    input [SLOT_W-1:0] slot;
    reg [2:0] slot_wide;
    begin
      slot_wide = 3'd0;
      slot_wide[SLOT_W-1:0] = slot;
      job_id = {queue_number, slot_wide};
    end
  endfunction

  // REGISTERS
  wire [    NQ*64-1:0] sq_base_unused;
  wire [    NQ*16-1:0] sq_size_unused;
  wire [    NQ*16-1:0] sq_head_unused;
  wire [    NQ*16-1:0] sq_fetch;
  wire [    NQ*16-1:0] sq_tail;
  wire [    NQ*64-1:0] cq_base_unused;
  wire [    NQ*16-1:0] cq_size_unused;
  wire [    NQ*16-1:0] cq_head_unused;
  wire [    NQ*16-1:0] cq_tail_unused;
  wire [    NQ*64-1:0] sq_addr;
  wire [    NQ*64-1:0] cq_addr;
  wire [       NQ-1:0] cq_room;
  wire [       NQ-1:0] enable;
  wire [       NQ-1:0] abort;
  wire [       NQ-1:0] halted;
  wire [       NQ-1:0] cpl_halt;
  reg  [       NQ-1:0] sq_advance;
  reg  [       NQ-1:0] sq_taken;
  reg  [       NQ-1:0] cq_advance;
  reg  [       NQ-1:0] halt;
  reg  [     NQ*8-1:0] halt_code;
  wire [       NQ-1:0] busy;
  wire [       NQ-1:0] cq_write;
  reg  [       NQ-1:0] cpl_busy_q;  // record chosen and not yet answered
  wire                 idle;
  reg                  job_written;
  wire                 enc_done_fire;

  mz_jfe_regs #(
      .NUM_ENGINES   (NUM_ENGINES),
      .LANES         (LANES),
      .LLR_W         (LLR_W),
      .HARQ_W        (HARQ_W),
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (s_axil_awprot),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_arprot             (s_axil_arprot),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .irq                       (irq),
      .mz_jfe_regs_sq_base_o     (sq_base_unused),
      .mz_jfe_regs_sq_size_o     (sq_size_unused),
      .mz_jfe_regs_sq_head_o     (sq_head_unused),
      .mz_jfe_regs_sq_fetch_o    (sq_fetch),
      .mz_jfe_regs_sq_tail_o     (sq_tail),
      .mz_jfe_regs_cq_base_o     (cq_base_unused),
      .mz_jfe_regs_cq_size_o     (cq_size_unused),
      .mz_jfe_regs_cq_head_o     (cq_head_unused),
      .mz_jfe_regs_cq_tail_o     (cq_tail_unused),
      .mz_jfe_regs_sq_addr_o     (sq_addr),
      .mz_jfe_regs_cq_addr_o     (cq_addr),
      .mz_jfe_regs_cq_room_o     (cq_room),
      .mz_jfe_regs_enable_o      (enable),
      .mz_jfe_regs_abort_o       (abort),
      .mz_jfe_regs_halted_o      (halted),
      .mz_jfe_regs_cpl_halt_o    (cpl_halt),
      .mz_jfe_regs_cq_write_o    (cq_write),
      .mz_jfe_regs_stop_o        (mz_jfe_stop_o),
      .mz_jfe_regs_discard_o     (mz_jfe_discard_o),
      .mz_jfe_regs_drain_clear_o (mz_jfe_drain_clear_o),
      .mz_jfe_regs_drain_index_o (mz_jfe_drain_index_o),
      .mz_jfe_regs_sq_advance_i  (sq_advance),
      .mz_jfe_regs_sq_taken_i    (sq_taken),
      .mz_jfe_regs_cq_advance_i  (cq_advance),
      .mz_jfe_regs_halt_i        (halt),
      .mz_jfe_regs_halt_code_i   (halt_code),
      .mz_jfe_regs_busy_i        (busy),
      .mz_jfe_regs_cpl_out_i     (cpl_busy_q),
      .mz_jfe_regs_idle_i        (idle),
      .mz_jfe_regs_held_i        (mz_jfe_held_i),
      .mz_jfe_regs_held_tag_i    (mz_jfe_held_tag_i),
      .mz_jfe_regs_closed_i      (mz_jfe_closed_i),
      .mz_jfe_regs_drain_valid_i (mz_jfe_drain_valid_i),
      .mz_jfe_regs_drain_tag_i   (mz_jfe_drain_tag_i),
      .mz_jfe_regs_drain_count_i (mz_jfe_drain_count_i),
      .mz_jfe_regs_job_written_i (job_written),
      .mz_jfe_regs_cb_decoded_i  (mz_jfe_cbw_valid_i && !mz_jfe_cbw_aborted_i),
      .mz_jfe_regs_cb_failed_i   (mz_jfe_cbw_valid_i && !mz_jfe_cbw_aborted_i && !mz_jfe_cbw_pass_i),
      .mz_jfe_regs_axi_err_i     (mz_jfe_axi_err_i),
      .mz_jfe_regs_harq_rd_err_i (mz_jfe_wb_valid_i && mz_jfe_wb_rd_err_i),
      .mz_jfe_regs_harq_wr_err_i (mz_jfe_wb_valid_i && mz_jfe_wb_wr_err_i),
      .mz_jfe_regs_data_err_i    (mz_jfe_werr_valid_i),
      .mz_jfe_regs_in_rd_err_i   (enc_done_fire && mz_jfe_enc_done_rec_i[MZ_C_IN_RD_ERR])
  );

  assign mz_jfe_abort_o = abort;

  // PER-QUEUE POINTERS
  reg  [ SLOT_W-1:0] alloc_slot_q  [0:NQ-1];
  reg  [ SLOT_W-1:0] retire_slot_q [0:NQ-1];
  reg  [COUNT_W-1:0] count_q       [0:NQ-1];

  // FETCH CHOICE
  wire [NQ-1:0] fetch_ready;
  wire [NQ-1:0] fetch_first;
  reg  [   2:0] fetch_queue;
  wire          fetch_load;

  genvar queue;

  generate
    for (queue = 0; queue < NQ; queue = queue + 1) begin : g_fetch
      assign fetch_ready[queue] = enable[queue] && !abort[queue] && !halted[queue] &&
          !mz_jfe_stop_o && (sq_fetch[queue*16+:16] != sq_tail[queue*16+:16]) &&
          (count_q[queue] < SLOTS_PER_QUEUE);
      assign busy[queue] = (count_q[queue] != {COUNT_W{1'b0}});
    end
  endgenerate

  assign fetch_first = fetch_ready & (~fetch_ready + 1'b1);

  integer pick;

  always @(*) begin
    fetch_queue = 3'd0;
    for (pick = 0; pick < NQ; pick = pick + 1) begin
      if (fetch_first[pick]) begin
        fetch_queue = pick[2:0];
      end
    end
  end

  // Reads in flight, in request order. A context read names its job by queue and slot and has no
  // ring index.
  wire                     pending_push_ready;
  wire                     pending_valid;
  wire [      FETCH_W-1:0] pending_data;
  wire [FETCH_COUNT_W-1:0] pending_count;
  wire                     rd_fire = mz_jfe_rd_valid_i && mz_jfe_rd_ready_o;
  wire                     pending_ctx = pending_data[FETCH_W-1];
  wire [              2:0] pending_queue = pending_data[FETCH_W-2-:3];
  wire [       SLOT_W-1:0] pending_slot = pending_data[16+:SLOT_W];
  wire                     desc_fire = rd_fire && !pending_ctx;
  wire                     ctx_fire = rd_fire && pending_ctx;
  wire                     rdreq_free = !mz_jfe_rdreq_valid_o || mz_jfe_rdreq_ready_i;

  // CONTEXT READ REQUESTS
  // A waiting context read goes ahead of the next fetch, so it holds fetching for one read at most.
  // While reads wait no fetch starts, so only the jobs already fetched can add to them, and the
  // queue never fills. A checked job is therefore never held, and a descriptor beat never waits
  // on a read request that may itself wait for the R channel.
  wire                 ctx_need;
  wire [CTX_REQ_W-1:0] ctx_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 ctx_push_ready;  // never low at a push, which the checker asserts
  wire [          3:0] ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 ctx_req;
  wire [CTX_REQ_W-1:0] ctx_req_data;
  wire [          2:0] ctx_queue = ctx_req_data[CTX_REQ_W-1-:3];
  wire [   SLOT_W-1:0] ctx_slot = ctx_req_data[64+:SLOT_W];
  wire [         63:0] ctx_addr = ctx_req_data[63:0];
  wire                 ctx_load = ctx_req && pending_push_ready && rdreq_free;
  wire [  FETCH_W-1:0] push_data = ctx_req ? {1'b1, ctx_queue, ctx_slot, 16'd0} :
      {1'b0, fetch_queue, alloc_slot_q[fetch_queue], sq_fetch[fetch_queue*16+:16]};

  mz_fifo #(
      .DEPTH(CTX_DEPTH),
      .WIDTH(CTX_REQ_W)
  ) u_ctx_requests (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctx_need),
      .push_ready(ctx_push_ready),
      .push_data (ctx_push_data),
      .pop_valid (ctx_req),
      .pop_ready (ctx_load),
      .pop_data  (ctx_req_data),
      .count     (ctx_count)
  );

  assign fetch_load = (|fetch_ready) && pending_push_ready && rdreq_free && !ctx_req;

  mz_fifo #(
      .DEPTH(FETCH_DEPTH),
      .WIDTH(FETCH_W)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_load || ctx_load),
      .push_ready(pending_push_ready),
      .push_data (push_data),
      .pop_valid (pending_valid),
      .pop_ready (rd_fire),
      .pop_data  (pending_data),
      .count     (pending_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_jfe_rdreq_valid_o <= 1'b0;
      mz_jfe_rdreq_addr_o  <= 64'd0;
    end else if (ctx_load) begin
      mz_jfe_rdreq_valid_o <= 1'b1;
      mz_jfe_rdreq_addr_o  <= ctx_addr;
    end else if (fetch_load) begin
      mz_jfe_rdreq_valid_o <= 1'b1;
      mz_jfe_rdreq_addr_o  <= sq_addr[fetch_queue*64+:64];
    end else if (mz_jfe_rdreq_ready_i) begin
      mz_jfe_rdreq_valid_o <= 1'b0;
    end
  end

  assign mz_jfe_rdreq_beats_o = 16'd1;
  assign mz_jfe_rdreq_first_o = 1'b0;

  // The fetch index moves with the request, SQ_HEAD only once the beat is taken
  always @(*) begin
    sq_advance = {NQ{1'b0}};
    sq_taken   = {NQ{1'b0}};
    if (fetch_load) begin
      sq_advance[fetch_queue] = 1'b1;
    end
    if (desc_fire) begin
      sq_taken[pending_queue] = 1'b1;
    end
  end

  // DESCRIPTOR CHECK
  reg          desc_busy_q;
  reg          desc_fetch_err_q;
  reg  [511:0] desc_q;
  reg  [  2:0] desc_queue_q;
  reg  [SLOT_W-1:0] desc_slot_q;
  reg  [ 15:0] desc_index_q;
  reg          check_start_q;
  wire         check_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 16:1] check_fail;  // bit 9 is the tag check made here
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  7:0] check_sched;
  wire         check_partial;
  reg          commit_q;      // the fetch error path commits without checks

  assign mz_jfe_rd_ready_o = pending_valid && (pending_ctx || !desc_busy_q);

  mz_jfe_check u_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mz_jfe_check_start_i(check_start_q),
      .mz_jfe_check_desc_i (desc_q),
      .mz_jfe_check_done_o   (check_done),
      .mz_jfe_check_fail_o   (check_fail),
      .mz_jfe_check_sched_o  (check_sched),
      .mz_jfe_check_partial_o(check_partial)
  );

  // TAG IN USE (check 9)
  wire [NUM_SLOTS-1:0] slot_occ;
  wire [NUM_SLOTS-1:0] slot_done;
  wire [NUM_SLOTS-1:0] slot_live;
  wire [NUM_SLOTS*8-1:0] slot_tag;
  wire [NUM_SLOTS*8-1:0] slot_err;
  wire [NUM_SLOTS*16-1:0] slot_cookie;
  wire [NUM_SLOTS*16-1:0] slot_index;
  wire [   7:0] desc_tag = desc_q[MZ_D_TAG+:8];
  wire          desc_decode = (desc_q[MZ_D_OP+:2] == MZ_OP_DECODE);
  reg           tag_in_use;

  integer entry;

  always @(*) begin
    tag_in_use = 1'b0;
    for (entry = 0; entry < NUM_SLOTS; entry = entry + 1) begin
      if (slot_live[entry] && (slot_tag[entry*8+:8] == desc_tag)) begin
        tag_in_use = 1'b1;
      end
    end
    for (entry = 0; entry < MZ_DRAIN_ENTRIES; entry = entry + 1) begin
      if (mz_jfe_drain_valid_i[entry] && (mz_jfe_drain_tag_i[entry*8+:8] == desc_tag)) begin
        tag_in_use = 1'b1;
      end
    end
  end

  // FIRST FAILING CHECK
  // Codes 13 to 16 rank between 5 and 6.
  wire [16:1] fail = {check_fail[16:10], desc_decode && tag_in_use, check_fail[8:1]};
  reg  [ 7:0] fail_code;

  integer code;

  always @(*) begin
    fail_code = MZ_DE_NONE;
    for (code = 12; code >= 6; code = code - 1) begin
      if (fail[code]) begin
        fail_code = code[7:0];
      end
    end
    for (code = 16; code >= 13; code = code - 1) begin
      if (fail[code]) begin
        fail_code = code[7:0];
      end
    end
    for (code = 5; code >= 1; code = code - 1) begin
      if (fail[code]) begin
        fail_code = code[7:0];
      end
    end
  end

  wire          commit = commit_q || check_done;
  wire [   6:0] ctx_rows = {1'b0, desc_q[MZ_D_C+2+:6]} + {6'd0, |desc_q[MZ_D_C+:2]};

  assign ctx_need = check_done && (fail_code == MZ_DE_NONE) && desc_decode && check_partial;
  assign ctx_push_data = {desc_queue_q, desc_slot_q,
                          desc_q[MZ_D_CBS_ADDR+:64] + {51'd0, ctx_rows, 6'd0}};
  wire [   7:0] commit_err = desc_fetch_err_q ? MZ_JOB_ERR_FETCH : fail_code;
  wire [INDEX_W-1:0] commit_index = {desc_queue_q, desc_slot_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_busy_q        <= 1'b0;
      desc_fetch_err_q   <= 1'b0;
      desc_q             <= 512'd0;
      desc_queue_q       <= 3'd0;
      desc_slot_q        <= {SLOT_W{1'b0}};
      desc_index_q       <= 16'd0;
      check_start_q      <= 1'b0;
      commit_q           <= 1'b0;
      mz_jfe_job_valid_o <= 1'b0;
      mz_jfe_job_id_o    <= 6'd0;
      mz_jfe_job_err_o   <= 8'd0;
      mz_jfe_job_desc_o  <= 512'd0;
      mz_jfe_job_sched_o <= 8'd0;
    end else begin
      check_start_q      <= 1'b0;
      commit_q           <= 1'b0;
      mz_jfe_job_valid_o <= 1'b0;
      if (desc_fire) begin
        desc_busy_q      <= 1'b1;
        desc_fetch_err_q <= mz_jfe_rd_err_i;
        desc_q           <= mz_jfe_rd_err_i ? 512'd0 : mz_jfe_rd_data_i;
        desc_queue_q     <= pending_queue;
        desc_slot_q      <= pending_slot;
        desc_index_q     <= pending_data[15:0];
        check_start_q    <= !mz_jfe_rd_err_i;
        commit_q         <= mz_jfe_rd_err_i;
      end
      if (commit) begin
        desc_busy_q        <= 1'b0;
        mz_jfe_job_valid_o <= 1'b1;
        mz_jfe_job_id_o    <= job_id(desc_queue_q, desc_slot_q);
        mz_jfe_job_err_o   <= commit_err;
        mz_jfe_job_desc_o  <= desc_q;
        mz_jfe_job_sched_o <= desc_fetch_err_q ? 8'd0 : check_sched;
      end
    end
  end

  // CONTEXT BEAT TO TBM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_jfe_ctx_valid_o <= 1'b0;
      mz_jfe_ctx_job_o   <= 6'd0;
      mz_jfe_ctx_err_o   <= 1'b0;
      mz_jfe_ctx_rec_o   <= {CTX_W{1'b0}};
    end else begin
      mz_jfe_ctx_valid_o <= ctx_fire;
      if (ctx_fire) begin
        mz_jfe_ctx_job_o <= job_id(pending_queue, pending_slot);
        mz_jfe_ctx_err_o <= mz_jfe_rd_err_i;
        mz_jfe_ctx_rec_o <= mz_jfe_rd_err_i ? {CTX_W{1'b0}} : mz_jfe_rd_data_i[CTX_W-1:0];
      end
    end
  end

  // DONE ARBITER
  // One completion a cycle, TBM first. An encode job's done waits a cycle at most.
  wire [INDEX_W-1:0] tbm_index = {mz_jfe_done_job_i[5:3], mz_jfe_done_job_i[SLOT_W-1:0]};
  wire [INDEX_W-1:0] rmt_index = {mz_jfe_enc_done_job_i[5:3], mz_jfe_enc_done_job_i[SLOT_W-1:0]};
  wire [  RAM_W-1:0] done_data = mz_jfe_done_valid_i ?
      {mz_jfe_done_ctx_i, mz_jfe_done_rec_i[159:64], mz_jfe_done_rec_i[7:0]} :
      {{XW_W{1'b0}}, mz_jfe_enc_done_rec_i[159:64], mz_jfe_enc_done_rec_i[7:0]};

  assign mz_jfe_enc_done_ready_o = !mz_jfe_done_valid_i;
  assign enc_done_fire = mz_jfe_enc_done_valid_i && mz_jfe_enc_done_ready_o;

  // RECORD RAM
  wire [INDEX_W-1:0] done_index = mz_jfe_done_valid_i ? tbm_index : rmt_index;
  wire               done_fire = (mz_jfe_done_valid_i && mz_jfe_done_ready_o) || enc_done_fire;
  reg                select_valid_q;
  reg  [        2:0] select_queue_q;
  wire               select_load;
  reg  [        2:0] select_queue;
  wire [INDEX_W-1:0] select_index = {select_queue, retire_slot_q[select_queue]};
  wire [INDEX_W-1:0] held_index = {select_queue_q, retire_slot_q[select_queue_q]};
  wire [  RAM_W-1:0] ram_record;

  assign mz_jfe_done_ready_o = 1'b1;

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(RAM_W),
      .LANES(1)
  ) u_records (
      .clk  (clk),
      .re   (select_load),
      .raddr(select_index),
      .rdata(ram_record),
      .we   (done_fire),
      .waddr(done_index),
      .wdata(done_data)
  );

  // COMPLETION CHOICE
  // The oldest job of each queue is written once its record is known and the ring has room. A tail
  // or size write that is being taken holds the choice for a cycle, so that the room is checked
  // against the new tail.
  wire [NQ-1:0] cpl_ready;
  wire [NQ-1:0] cpl_first;

  generate
    for (queue = 0; queue < NQ; queue = queue + 1) begin : g_cpl
      wire [INDEX_W-1:0] head_index = {queue[2:0], retire_slot_q[queue]};

      assign cpl_ready[queue] = slot_occ[head_index] && slot_done[head_index] &&
          !cpl_busy_q[queue] && !cpl_halt[queue] && cq_room[queue] && !cq_write[queue];
    end
  endgenerate

  assign cpl_first = cpl_ready & (~cpl_ready + 1'b1);
  assign select_load = (|cpl_ready) && !select_valid_q && !mz_jfe_cpl_valid_o;

  always @(*) begin
    select_queue = 3'd0;
    for (pick = 0; pick < NQ; pick = pick + 1) begin
      if (cpl_first[pick]) begin
        select_queue = pick[2:0];
      end
    end
  end

  // RECORD
  wire [ 7:0] held_err = slot_err[held_index*8+:8];
  wire        held_abort = abort[select_queue_q];
  wire        held_fetch_err = (held_err == MZ_JOB_ERR_FETCH);
  reg  [159:0] record;

  always @(*) begin
    record = 160'd0;
    if (held_abort) begin
      record[MZ_C_STATUS+:8] = MZ_ST_ABORTED;
    end else if (held_fetch_err) begin
      record[MZ_C_STATUS+:8] = MZ_ST_FETCH_ERR;
    end else if (held_err != MZ_DE_NONE) begin
      record[MZ_C_STATUS+:8] = MZ_ST_DESC_ERR;
    end else begin
      record[MZ_C_STATUS+:8] = ram_record[7:0];
    end
    if (!held_fetch_err) begin
      record[MZ_C_TAG+:8]     = slot_tag[held_index*8+:8];
      record[MZ_C_COOKIE+:16] = slot_cookie[held_index*16+:16];
    end
    if (!held_fetch_err) begin
      record[MZ_C_DESC_ERR+:8] = held_err;
    end
    record[MZ_C_SQ_INDEX+:16] = slot_index[held_index*16+:16];
    record[MZ_C_QUEUE+:3]     = select_queue_q;
    if (!held_abort && (held_err == MZ_DE_NONE) && (ram_record[7:0] != MZ_ST_ABORTED)) begin
      record[159:64] = ram_record[REC_W-1:8];
    end
  end

  reg [159:0] cpl_record_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q     <= 1'b0;
      select_queue_q     <= 3'd0;
      mz_jfe_cpl_valid_o <= 1'b0;
      mz_jfe_cpl_addr_o  <= 64'd0;
      mz_jfe_cpl_queue_o <= 3'd0;
      mz_jfe_cpl_job_o   <= 6'd0;
      mz_jfe_cpl_ctx_o   <= {XW_W{1'b0}};
      cpl_record_q       <= 160'd0;
    end else begin
      if (select_load) begin
        select_valid_q <= 1'b1;
        select_queue_q <= select_queue;
      end else if (select_valid_q) begin
        select_valid_q     <= 1'b0;
        mz_jfe_cpl_valid_o <= 1'b1;
        mz_jfe_cpl_addr_o  <= cq_addr[select_queue_q*64+:64];
        mz_jfe_cpl_queue_o <= select_queue_q;
        mz_jfe_cpl_job_o   <= job_id(select_queue_q, retire_slot_q[select_queue_q]);
        cpl_record_q       <= record;
        mz_jfe_cpl_ctx_o   <= (held_err == MZ_DE_NONE) ? ram_record[REC_W+:XW_W] : {XW_W{1'b0}};
      end else if (mz_jfe_cpl_ready_i) begin
        mz_jfe_cpl_valid_o <= 1'b0;
      end
    end
  end

  assign mz_jfe_cpl_rec_o = {352'd0, cpl_record_q};

  // RETIRE ON THE RECORD'S RESPONSE
  always @(*) begin
    cq_advance  = {NQ{1'b0}};
    halt        = {NQ{1'b0}};
    halt_code   = {(NQ * 8) {1'b0}};
    job_written = 1'b0;
    if (mz_jfe_cpl_done_valid_i) begin
      if (mz_jfe_cpl_done_err_i) begin
        halt[mz_jfe_cpl_done_queue_i]                 = 1'b1;
        halt_code[mz_jfe_cpl_done_queue_i*8+:8]       = 8'd2;
      end else begin
        cq_advance[mz_jfe_cpl_done_queue_i] = 1'b1;
        job_written                         = 1'b1;
      end
    end
    if (commit && desc_fetch_err_q) begin
      halt[desc_queue_q]           = 1'b1;
      halt_code[desc_queue_q*8+:8] = 8'd1;
    end
  end

  generate
    for (queue = 0; queue < NQ; queue = queue + 1) begin : g_pointer
      wire allocate = fetch_load && (fetch_queue == queue);
      wire retire = mz_jfe_cpl_done_valid_i && (mz_jfe_cpl_done_queue_i == queue);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alloc_slot_q[queue]  <= {SLOT_W{1'b0}};
          retire_slot_q[queue] <= {SLOT_W{1'b0}};
          count_q[queue]       <= {COUNT_W{1'b0}};
          cpl_busy_q[queue]    <= 1'b0;
        end else begin
          if (allocate) begin
            alloc_slot_q[queue] <= next_slot(alloc_slot_q[queue]);
          end
          if (retire) begin
            retire_slot_q[queue] <= next_slot(retire_slot_q[queue]);
          end
          count_q[queue] <= count_q[queue] + {{(COUNT_W - 1) {1'b0}}, allocate} -
              {{(COUNT_W - 1) {1'b0}}, retire};
          if (select_load && (select_queue == queue)) begin
            cpl_busy_q[queue] <= 1'b1;
          end else if (retire) begin
            cpl_busy_q[queue] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // JOB TABLE
  genvar index;

  generate
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin : g_slot
      localparam integer SLOT = index % (1 << SLOT_W);
      localparam [INDEX_W-1:0] INDEX_BITS = index;
      localparam [2:0] QUEUE = INDEX_BITS[INDEX_W-1-:3];
      localparam [SLOT_W-1:0] SLOT_BITS = INDEX_BITS[SLOT_W-1:0];

      if (SLOT < JOBS_PER_QUEUE) begin : g_used
        reg         occ_q;
        reg         fetched_q;
        reg         done_q;
        reg  [ 7:0] err_q;
        reg         decode_q;
        reg  [ 7:0] tag_q;
        reg  [15:0] cookie_q;
        reg  [15:0] index_q;

        wire allocate = fetch_load && (fetch_queue == QUEUE) &&
            (alloc_slot_q[QUEUE] == SLOT_BITS);
        wire fill = commit && (commit_index == index);
        wire finish = done_fire && (done_index == index);
        wire retire = mz_jfe_cpl_done_valid_i && (mz_jfe_cpl_done_queue_i == QUEUE) &&
            (retire_slot_q[QUEUE] == SLOT_BITS);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            occ_q     <= 1'b0;
            fetched_q <= 1'b0;
            done_q    <= 1'b0;
            err_q     <= 8'd0;
            decode_q  <= 1'b0;
            tag_q     <= 8'd0;
            cookie_q  <= 16'd0;
            index_q   <= 16'd0;
          end else begin
            if (allocate) begin
              occ_q     <= 1'b1;
              fetched_q <= 1'b0;
              done_q    <= 1'b0;
            end
            if (fill) begin
              fetched_q <= 1'b1;
              err_q     <= commit_err;
              decode_q  <= desc_decode && !desc_fetch_err_q;
              tag_q     <= desc_tag;
              cookie_q  <= desc_q[MZ_D_COOKIE+:16];
              index_q   <= desc_index_q;
              done_q    <= (commit_err != MZ_DE_NONE);
            end
            if (finish) begin
              done_q <= 1'b1;
            end
            if (retire) begin
              occ_q     <= 1'b0;
              fetched_q <= 1'b0;
              done_q    <= 1'b0;
            end
          end
        end

        assign slot_occ[index] = occ_q;
        assign slot_done[index] = done_q;
        assign slot_live[index] = occ_q && fetched_q && decode_q;
        assign slot_tag[index*8+:8] = tag_q;
        assign slot_err[index*8+:8] = err_q;
        assign slot_cookie[index*16+:16] = cookie_q;
        assign slot_index[index*16+:16] = index_q;
      end else begin : g_unused
        assign slot_occ[index] = 1'b0;
        assign slot_done[index] = 1'b0;
        assign slot_live[index] = 1'b0;
        assign slot_tag[index*8+:8] = 8'd0;
        assign slot_err[index*8+:8] = 8'd0;
        assign slot_cookie[index*16+:16] = 16'd0;
        assign slot_index[index*16+:16] = 16'd0;
      end
    end
  endgenerate

  // IDLE
  assign idle = !(|slot_occ) && !mz_jfe_rdreq_valid_o && (pending_count == {FETCH_COUNT_W{1'b0}}) &&
      !desc_busy_q && !ctx_req && !mz_jfe_ctx_valid_o && !mz_jfe_job_valid_o && !select_valid_q && !mz_jfe_cpl_valid_o &&
      mz_jfe_dma_idle_i && mz_jfe_dsp_idle_i && mz_jfe_rrc_idle_i && mz_jfe_hcb_idle_i &&
      mz_jfe_tbm_idle_i && mz_jfe_opk_idle_i && mz_jfe_eng_idle_i && mz_jfe_enc_idle_i &&
      mz_jfe_rmt_idle_i;

endmodule
