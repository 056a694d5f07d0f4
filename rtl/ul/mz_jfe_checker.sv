// Handshake, register, ring address and completion-order assertions for mz_jfe.
module mz_jfe_checker #(
    parameter int JOBS_PER_QUEUE = 4
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 7:0] irq,

    // DESCRIPTOR FETCH
    input logic        mz_jfe_rdreq_valid_o,
    input logic        mz_jfe_rdreq_ready_i,
    input logic [63:0] mz_jfe_rdreq_addr_o,
    input logic [15:0] mz_jfe_rdreq_beats_o,
    input logic        mz_jfe_rd_valid_i,
    input logic        mz_jfe_rd_ready_o,
    input logic        pending_valid,
    input logic        fetch_load,
    input logic [ 2:0] fetch_queue,
    input logic        ctx_need,
    input logic        ctx_push_ready,
    input logic        ctx_load,
    input logic [ 5:0] ctx_load_job,
    input logic        mz_jfe_ctx_valid_o,
    input logic [ 5:0] mz_jfe_ctx_job_o,
    input logic        mz_jfe_ctx_err_o,
    input logic        mz_jfe_rd_err_i,
    input logic        pending_ctx,

    // JOB EVENTS AND COMPLETION
    input logic         mz_jfe_job_valid_o,
    input logic [  5:0] mz_jfe_job_id_o,
    input logic [511:0] mz_jfe_job_desc_o,
    input logic [  7:0] mz_jfe_job_err_o,
    input logic [  7:0] mz_jfe_job_sched_o,
    input logic         mz_jfe_cpl_valid_o,
    input logic         mz_jfe_cpl_ready_i,
    input logic [ 63:0] mz_jfe_cpl_addr_o,
    input logic [  2:0] mz_jfe_cpl_queue_o,
    input logic [  5:0] mz_jfe_cpl_job_o,
    input logic [511:0] mz_jfe_cpl_rec_o,
    input logic [392:0] mz_jfe_cpl_ctx_o,
    input logic         mz_jfe_cpl_done_valid_i,
    input logic [  2:0] mz_jfe_cpl_done_queue_i,
    input logic [  7:0] busy,

    // QUEUE REGISTERS
    input logic [511:0] mz_jfe_sq_base_q,
    input logic [127:0] sq_head,
    input logic [127:0] sq_fetch,
    input logic [127:0] mz_jfe_sq_size_q,
    input logic [511:0] mz_jfe_cq_base_q,
    input logic [127:0] mz_jfe_cq_tail_q,
    input logic [127:0] mz_jfe_cq_size_q,
    input logic [  7:0] enable,
    input logic [  7:0] halted
);

`include "mz_defs.vh"

  localparam int NQ = 8;
  localparam int D_TAG = 264;
  localparam int D_COOKIE = 496;
  localparam int C_TAG = 8;
  localparam int C_COOKIE = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  wire rdreq_fire = mz_jfe_rdreq_valid_o && mz_jfe_rdreq_ready_i;
  wire rd_fire = mz_jfe_rd_valid_i && mz_jfe_rd_ready_o;
  wire cpl_fire = mz_jfe_cpl_valid_o && mz_jfe_cpl_ready_i;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid && !mz_jfe_rdreq_valid_o && !mz_jfe_rd_ready_o &&
      !mz_jfe_job_valid_o && !mz_jfe_cpl_valid_o && irq == 8'd0)
  else mz_check_pkg::fail("jfe: a_quiet_in_reset");

  // AXI4-LITE
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else mz_check_pkg::fail("jfe: a_b_held");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else mz_check_pkg::fail("jfe: a_r_held");

  a_one_transaction :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_rvalid && s_axil_bvalid))
  else mz_check_pkg::fail("jfe: a_one_transaction");

  // DESCRIPTOR FETCH
  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_rdreq_valid_o && !mz_jfe_rdreq_ready_i |=> mz_jfe_rdreq_valid_o && $stable(
      mz_jfe_rdreq_addr_o
  ))
  else mz_check_pkg::fail("jfe: a_rdreq_held");

  a_rdreq_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_rdreq_valid_o |-> mz_jfe_rdreq_beats_o == 16'd1)
  else mz_check_pkg::fail("jfe: a_rdreq_one_beat");

  a_rdreq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_rdreq_valid_o |-> mz_jfe_rdreq_addr_o[5:0] == 6'd0)
  else mz_check_pkg::fail("jfe: a_rdreq_aligned");

  a_beat_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_rd_ready_o |-> pending_valid)
  else mz_check_pkg::fail("jfe: a_beat_has_fetch");

  // JOB EVENTS
  a_job_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_job_valid_o |-> mz_jfe_job_id_o[2:0] < JOBS_PER_QUEUE)
  else mz_check_pkg::fail("jfe: a_job_slot_in_table");

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mz_jfe_job_valid_o, mz_jfe_cpl_valid_o, mz_jfe_cpl_done_valid_i}
  ))
  else mz_check_pkg::fail("jfe: a_job_known");

  // COMPLETION RECORDS
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o && !mz_jfe_cpl_ready_i |=> mz_jfe_cpl_valid_o && $stable(
      {mz_jfe_cpl_addr_o, mz_jfe_cpl_queue_o, mz_jfe_cpl_job_o, mz_jfe_cpl_rec_o}
  ))
  else mz_check_pkg::fail("jfe: a_cpl_held");

  a_cpl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_cpl_valid_o |-> mz_jfe_cpl_addr_o[5:0] == 6'd0)
  else mz_check_pkg::fail("jfe: a_cpl_aligned");

  a_cpl_queue_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> mz_jfe_cpl_rec_o[50:48] == mz_jfe_cpl_queue_o && mz_jfe_cpl_job_o[5:3] == mz_jfe_cpl_queue_o)
  else mz_check_pkg::fail("jfe: a_cpl_queue_field");

  a_cpl_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_cpl_valid_o |-> mz_jfe_cpl_rec_o[7:0] <= 8'd6)
  else mz_check_pkg::fail("jfe: a_cpl_status_code");

  // ORDER PER QUEUE
  // Jobs are fetched and completed in slot order, so the record of a queue always names the slot
  // after the one of its previous record, and only one record of a queue is in flight.
  int unsigned fetched_slot[NQ];
  int unsigned written_slot[NQ];
  int          in_flight[NQ];
  int unsigned issued[NQ];
  int unsigned events[NQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        fetched_slot[q] <= 0;
        written_slot[q] <= 0;
        in_flight[q]    <= 0;
        issued[q]       <= 0;
        events[q]       <= 0;
      end
    end else begin
      if (mz_jfe_job_valid_o) begin
        fetched_slot[mz_jfe_job_id_o[5:3]] <= (fetched_slot[mz_jfe_job_id_o[5:3]] + 1) % JOBS_PER_QUEUE;
        events[mz_jfe_job_id_o[5:3]]       <= events[mz_jfe_job_id_o[5:3]] + 1;
      end
      if (cpl_fire) begin
        written_slot[mz_jfe_cpl_queue_o] <= (written_slot[mz_jfe_cpl_queue_o] + 1) % JOBS_PER_QUEUE;
        issued[mz_jfe_cpl_queue_o]       <= issued[mz_jfe_cpl_queue_o] + 1;
      end
      for (int q = 0; q < NQ; q++) begin
        in_flight[q] <= in_flight[q] + ((cpl_fire && mz_jfe_cpl_queue_o == q) ? 1 : 0) -
            ((mz_jfe_cpl_done_valid_i && mz_jfe_cpl_done_queue_i == q) ? 1 : 0);
      end
    end
  end

  a_job_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_job_valid_o |-> mz_jfe_job_id_o[2:0] == fetched_slot[mz_jfe_job_id_o[5:3]])
  else mz_check_pkg::fail("jfe: a_job_slot_order");

  a_cpl_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> mz_jfe_cpl_job_o[2:0] == written_slot[mz_jfe_cpl_queue_o])
  else mz_check_pkg::fail("jfe: a_cpl_slot_order");

  a_cpl_after_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> issued[mz_jfe_cpl_queue_o] < events[mz_jfe_cpl_queue_o])
  else mz_check_pkg::fail("jfe: a_cpl_after_job");

  a_one_record_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> in_flight[mz_jfe_cpl_queue_o] == 0)
  else mz_check_pkg::fail("jfe: a_one_record_per_queue");

  a_done_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_done_valid_i |-> in_flight[mz_jfe_cpl_done_queue_i] == 1)
  else mz_check_pkg::fail("jfe: a_done_has_record");

  a_busy_while_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_cpl_valid_o |-> busy[mz_jfe_cpl_queue_o])
  else mz_check_pkg::fail("jfe: a_busy_while_in_flight");

  // RECORDS IN QUEUE ORDER
  // A record names the oldest job event of its queue whose record was not yet taken, with that job's
  // tag and cookie (both zero after a fetch error, as in the event).
  localparam int DEPTH = 8;

  logic [ 5:0] order_job   [NQ][DEPTH];
  logic [23:0] order_ident [NQ][DEPTH];
  logic [ 7:0] order_err   [NQ][DEPTH];
  int unsigned order_read  [NQ];
  int unsigned order_count [NQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        order_read[q]  <= 0;
        order_count[q] <= 0;
      end
    end else begin
      if (mz_jfe_job_valid_o) begin
        order_job[mz_jfe_job_id_o[5:3]][(order_read[mz_jfe_job_id_o[5:3]] + order_count[mz_jfe_job_id_o[5:3]]) % DEPTH] <= mz_jfe_job_id_o;
        order_ident[mz_jfe_job_id_o[5:3]][(order_read[mz_jfe_job_id_o[5:3]] + order_count[mz_jfe_job_id_o[5:3]]) % DEPTH] <=
            {
          mz_jfe_job_desc_o[D_TAG+:8], mz_jfe_job_desc_o[D_COOKIE+:16]
        };
        order_err[mz_jfe_job_id_o[5:3]][(order_read[mz_jfe_job_id_o[5:3]] + order_count[mz_jfe_job_id_o[5:3]]) % DEPTH] <=
            mz_jfe_job_err_o;
      end
      if (cpl_fire) begin
        order_read[mz_jfe_cpl_queue_o] <= (order_read[mz_jfe_cpl_queue_o] + 1) % DEPTH;
      end
      for (int q = 0; q < NQ; q++) begin
        order_count[q] <= order_count[q] + ((mz_jfe_job_valid_o && mz_jfe_job_id_o[5:3] == q) ? 1 : 0) -
            ((cpl_fire && mz_jfe_cpl_queue_o == q) ? 1 : 0);
      end
    end
  end

  a_cpl_oldest_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> order_count[mz_jfe_cpl_queue_o] != 0 &&
      mz_jfe_cpl_job_o == order_job[mz_jfe_cpl_queue_o][order_read[mz_jfe_cpl_queue_o]] &&
      {mz_jfe_cpl_rec_o[C_TAG+:8], mz_jfe_cpl_rec_o[C_COOKIE+:16]} == order_ident[mz_jfe_cpl_queue_o][order_read[mz_jfe_cpl_queue_o]])
  else mz_check_pkg::fail("jfe: a_cpl_oldest_job");

  // A descriptor-error job keeps its code in the record, aborted or not. A fetch error has none.
  wire [7:0] oldest_err = order_err[mz_jfe_cpl_queue_o][order_read[mz_jfe_cpl_queue_o]];

  a_cpl_desc_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> mz_jfe_cpl_rec_o[MZ_C_DESC_ERR+:8] ==
      ((oldest_err == MZ_JOB_ERR_FETCH) ? 8'd0 : oldest_err))
  else mz_check_pkg::fail("jfe: a_cpl_desc_err");

  // RING BASE WRITES
  // The response rises in the cycle after the write is taken, so the enable, busy and base values of
  // that cycle are the copies registered here.
  logic [ 11:0] write_addr;
  logic         bvalid_q;
  logic [  7:0] enable_q;
  logic [  7:0] busy_q;
  logic [511:0] sq_base_q;
  logic [511:0] cq_base_q;
  logic [127:0] sq_head_q;
  logic [127:0] sq_fetch_q;
  logic [127:0] sq_size_q;
  logic [  7:0] fetch_out_q;  // a descriptor fetch of the queue requested and its beat not yet taken
  logic [127:0] cq_tail_q;
  logic [127:0] cq_size_q;
  logic [  7:0] halted_q;
  logic [  7:0] record_out_q;  // a record offered or written and not yet answered
  logic         done_q;
  logic [  2:0] done_queue_q;
  logic         rdreq_wait;
  logic         cpl_wait;
  logic [  2:0] rdreq_queue;
  logic         rdreq_ctx;  // the request offered is a context read
  logic [  5:0] rdreq_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr   <= 12'd0;
      bvalid_q     <= 1'b0;
      enable_q     <= 8'd0;
      busy_q       <= 8'd0;
      sq_base_q    <= '0;
      cq_base_q    <= '0;
      sq_head_q    <= '0;
      sq_fetch_q   <= '0;
      sq_size_q    <= '0;
      cq_tail_q    <= '0;
      cq_size_q    <= '0;
      halted_q     <= 8'd0;
      record_out_q <= 8'd0;
      done_q       <= 1'b0;
      done_queue_q <= 3'd0;
      rdreq_wait   <= 1'b0;
      cpl_wait     <= 1'b0;
      rdreq_queue  <= 3'd0;
      rdreq_ctx    <= 1'b0;
      rdreq_job    <= 6'd0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_addr <= s_axil_awaddr;
      end
      bvalid_q     <= s_axil_bvalid;
      enable_q     <= enable;
      busy_q       <= busy;
      sq_base_q    <= mz_jfe_sq_base_q;
      cq_base_q    <= mz_jfe_cq_base_q;
      sq_head_q    <= sq_head;
      sq_fetch_q   <= sq_fetch;
      sq_size_q    <= mz_jfe_sq_size_q;
      cq_tail_q    <= mz_jfe_cq_tail_q;
      cq_size_q    <= mz_jfe_cq_size_q;
      halted_q     <= halted;
      done_q       <= mz_jfe_cpl_done_valid_i;
      done_queue_q <= mz_jfe_cpl_done_queue_i;
      rdreq_wait   <= mz_jfe_rdreq_valid_o && !mz_jfe_rdreq_ready_i;
      cpl_wait     <= mz_jfe_cpl_valid_o && !mz_jfe_cpl_ready_i;
      for (int q = 0; q < NQ; q++) begin
        record_out_q[q] <= in_flight[q] != 0 || (mz_jfe_cpl_valid_o && mz_jfe_cpl_queue_o == q);
      end
      if (fetch_load) begin
        rdreq_queue <= fetch_queue;
        rdreq_ctx   <= 1'b0;
      end
      if (ctx_load) begin
        rdreq_ctx <= 1'b1;
        rdreq_job <= ctx_load_job;
      end
    end
  end

  wire       write_answer = s_axil_bvalid && !bvalid_q;
  wire [2:0] write_queue = write_addr[8:6] - 3'd4;
  wire       write_to_queue = (write_addr[11:8] == 4'h1) || (write_addr[11:8] == 4'h2);
  wire       write_sq_base = write_to_queue && (write_addr[5:0] == 6'h00 || write_addr[5:0] == 6'h04);
  wire       write_cq_base = write_to_queue && (write_addr[5:0] == 6'h14 || write_addr[5:0] == 6'h18);
  wire       write_cq_tail = write_to_queue && (write_addr[5:0] == 6'h24);
  wire       write_cq_size = write_to_queue && (write_addr[5:0] == 6'h1C);
  wire       write_cq_ring = write_cq_tail || write_cq_size;
  wire       write_sq_head = write_to_queue && (write_addr[5:0] == 6'h0C);
  wire       write_sq_size = write_to_queue && (write_addr[5:0] == 6'h08);
  wire       write_sq_ring = write_sq_head || write_sq_size;
  wire       base_closed = enable_q[write_queue] || busy_q[write_queue];

  a_base_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && (write_sq_base || write_cq_base) && base_closed |->
      s_axil_bresp == RESP_SLVERR && mz_jfe_sq_base_q == sq_base_q && mz_jfe_cq_base_q == cq_base_q)
  else mz_check_pkg::fail("jfe: a_base_refused");

  a_base_taken_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && !((write_sq_base || write_cq_base) && base_closed) && !write_cq_ring &&
      !write_sq_ring |->
      s_axil_bresp == RESP_OKAY)
  else mz_check_pkg::fail("jfe: a_base_taken_okay");

  a_bresp_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && bvalid_q |-> $stable(s_axil_bresp))
  else mz_check_pkg::fail("jfe: a_bresp_held");

  generate
    for (genvar q = 0; q < NQ; q++) begin : g_base
      a_sq_base_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_jfe_sq_base_q[q*64+:64] != sq_base_q[q*64+:64] |->
          write_answer && write_sq_base && write_queue == q && !base_closed)
      else mz_check_pkg::fail("jfe: a_sq_base_by_write");

      a_cq_base_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_jfe_cq_base_q[q*64+:64] != cq_base_q[q*64+:64] |->
          write_answer && write_cq_base && write_queue == q && !base_closed)
      else mz_check_pkg::fail("jfe: a_cq_base_by_write");
    end
  endgenerate

  // CQ_TAIL AND CQ_SIZE WRITES
  // A write that a disabled queue, idle or halted, would take is refused while a record of the queue
  // is out. A record's response advances CQ_TAIL by one, so a tail written after the record's AW
  // would be moved on past a slot that holds no record.
  wire ring_open = !enable_q[write_queue] && (!busy_q[write_queue] || halted_q[write_queue]);
  wire cq_refused = write_answer && write_cq_ring && s_axil_bresp == RESP_SLVERR;
  wire tail_taken = write_answer && write_cq_tail && s_axil_bresp == RESP_OKAY && ring_open;
  wire advance_of_write = done_q && done_queue_q == write_queue;

  a_cq_out_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && write_cq_ring && ring_open && record_out_q[write_queue] |->
      s_axil_bresp == RESP_SLVERR)
  else mz_check_pkg::fail("jfe: a_cq_out_refused");

  a_cq_closed_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && write_cq_ring && !ring_open |-> s_axil_bresp == RESP_OKAY)
  else mz_check_pkg::fail("jfe: a_cq_closed_okay");

  // A record refuses from the cycle after its choice, one cycle before it is offered, so a refusal
  // with no record out must see one offered by the cycle after the response.
  logic       refused_q;
  logic       refused_out_q;
  logic [2:0] refused_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q       <= 1'b0;
      refused_out_q   <= 1'b0;
      refused_queue_q <= 3'd0;
    end else begin
      refused_q       <= cq_refused;
      refused_out_q   <= record_out_q[write_queue] || (mz_jfe_cpl_valid_o && mz_jfe_cpl_queue_o == write_queue);
      refused_queue_q <= write_queue;
    end
  end

  a_cq_refused_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused_q |-> refused_out_q || in_flight[refused_queue_q] != 0 ||
      (mz_jfe_cpl_valid_o && mz_jfe_cpl_queue_o == refused_queue_q))
  else mz_check_pkg::fail("jfe: a_cq_refused_out");

  a_cq_refused_open :
  assert property (@(posedge clk) disable iff (!rst_n) cq_refused |-> ring_open)
  else mz_check_pkg::fail("jfe: a_cq_refused_open");

  a_cq_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_refused |-> mz_jfe_cq_size_q == cq_size_q &&
      (mz_jfe_cq_tail_q[write_queue*16+:16] == cq_tail_q[write_queue*16+:16] || advance_of_write))
  else mz_check_pkg::fail("jfe: a_cq_refused_unchanged");

  // The tail a record's response advances was not written after that record's AW
  logic [NQ-1:0] tail_written_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_written_out <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (mz_jfe_cpl_done_valid_i && mz_jfe_cpl_done_queue_i == q) begin
          tail_written_out[q] <= 1'b0;
        end else if (tail_taken && write_queue == q && record_out_q[q]) begin
          tail_written_out[q] <= 1'b1;
        end
      end
    end
  end

  a_record_keeps_written_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_done_valid_i |-> !tail_written_out[mz_jfe_cpl_done_queue_i] &&
      !(tail_taken && write_queue == mz_jfe_cpl_done_queue_i && record_out_q[mz_jfe_cpl_done_queue_i]))
  else mz_check_pkg::fail("jfe: a_record_keeps_written_tail");

  generate
    for (genvar q = 0; q < NQ; q++) begin : g_cq_ring
      a_cq_tail_by_write_or_record :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_jfe_cq_tail_q[q*16+:16] != cq_tail_q[q*16+:16] |->
          (tail_taken && write_queue == q) || (done_q && done_queue_q == q))
      else mz_check_pkg::fail("jfe: a_cq_tail_by_write_or_record");

      a_cq_size_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_jfe_cq_size_q[q*16+:16] != cq_size_q[q*16+:16] |->
          write_answer && write_cq_size && write_queue == q && s_axil_bresp == RESP_OKAY && ring_open)
      else mz_check_pkg::fail("jfe: a_cq_size_by_write");
    end
  endgenerate

  // SUBMISSION RING HEAD
  // Reads are answered in request order. A descriptor beat was read at SQ_BASE + 64 SQ_HEAD of its
  // queue, and SQ_HEAD moves one entry in the cycle after the beat is taken and otherwise only by a
  // taken write, so it never passes an entry whose beat was not taken.
  int unsigned fetches_out[NQ];
  logic [67:0] reads_open[$];  // {context read, queue, address} of each request taken
  logic        beat_q;
  logic [ 2:0] beat_queue_q;
  logic        beat_at_head_q;
  logic        beat_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open.delete();
      for (int q = 0; q < NQ; q++) fetches_out[q] <= 0;
      fetch_out_q    <= 8'd0;
      beat_q         <= 1'b0;
      beat_queue_q   <= 3'd0;
      beat_at_head_q <= 1'b0;
      beat_known_q   <= 1'b1;
    end else begin
      automatic logic [67:0] front = '0;
      automatic bit popped = 1'b0;
      if (rd_fire && reads_open.size() != 0) begin
        front  = reads_open.pop_front();
        popped = 1'b1;
      end
      if (rdreq_fire) begin
        reads_open.push_back({rdreq_ctx, rdreq_queue, mz_jfe_rdreq_addr_o});
      end
      beat_known_q   <= !rd_fire || (popped && front[67] == pending_ctx);
      beat_q         <= popped && !front[67];
      beat_queue_q   <= front[66:64];
      beat_at_head_q <= front[63:0] ==
          mz_jfe_sq_base_q[front[66:64]*64+:64] + {42'd0, sq_head[front[66:64]*16+:16], 6'd0};
      for (int q = 0; q < NQ; q++) begin
        fetches_out[q] <= fetches_out[q] + ((fetch_load && fetch_queue == q) ? 1 : 0) -
            ((popped && !front[67] && front[66:64] == q) ? 1 : 0);
        fetch_out_q[q] <= fetches_out[q] != 0;
      end
    end
  end

  a_beat_of_request :
  assert property (@(posedge clk) disable iff (!rst_n) beat_known_q)
  else mz_check_pkg::fail("jfe: a_beat_of_request");

  a_beat_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) beat_q |-> beat_at_head_q)
  else mz_check_pkg::fail("jfe: a_beat_at_head");

  function automatic logic [15:0] ring_step(logic [15:0] index, logic [15:0] size);
    return (index + 16'd1 == size) ? 16'd0 : index + 16'd1;
  endfunction

  // SQ_HEAD and SQ_SIZE writes of a ring that is open are refused while a fetch of the queue is in
  // flight. A taken SQ_HEAD write sets the fetch index too.
  wire sq_in_flight = fetch_out_q[write_queue];
  wire sq_head_taken = write_answer && write_sq_head && ring_open && !sq_in_flight;

  a_sq_ring_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && write_sq_ring |-> s_axil_bresp == ((ring_open && sq_in_flight) ? RESP_SLVERR : RESP_OKAY))
  else mz_check_pkg::fail("jfe: a_sq_ring_answer");

  a_sq_head_sets_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_head_taken |-> sq_fetch[write_queue*16+:16] == sq_head[write_queue*16+:16])
  else mz_check_pkg::fail("jfe: a_sq_head_sets_fetch");

  generate
    for (genvar q = 0; q < NQ; q++) begin : g_sq_ring
      wire beat_here = beat_q && beat_queue_q == q;

      a_sq_head_steps_on_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat_here |-> sq_head[q*16+:16] == ring_step(sq_head_q[q*16+:16], sq_size_q[q*16+:16]))
      else mz_check_pkg::fail("jfe: a_sq_head_steps_on_beat");

      a_sq_head_by_beat_or_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          sq_head[q*16+:16] != sq_head_q[q*16+:16] |-> beat_here || (sq_head_taken && write_queue == q))
      else mz_check_pkg::fail("jfe: a_sq_head_by_beat_or_write");

      a_sq_size_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_jfe_sq_size_q[q*16+:16] != sq_size_q[q*16+:16] |->
          write_answer && write_sq_size && write_queue == q && ring_open && !sq_in_flight)
      else mz_check_pkg::fail("jfe: a_sq_size_by_write");
    end
  endgenerate

  // RECORD_OUT reads 1 from the cycle after a record is chosen, one before it is offered, until its
  // response, and bits 7:4 read 0.
  logic       status_read_q;
  logic [2:0] status_queue_q;
  logic       status_out_q;
  wire        ar_fire = s_axil_arvalid && s_axil_arready;
  wire [2:0]  read_queue = s_axil_araddr[8:6] - 3'd4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_read_q  <= 1'b0;
      status_queue_q <= 3'd0;
      status_out_q   <= 1'b0;
    end else begin
      status_read_q  <= ar_fire && (s_axil_araddr[11:8] == 4'h1 || s_axil_araddr[11:8] == 4'h2) &&
          s_axil_araddr[5:0] == 6'h2C;
      status_queue_q <= read_queue;
      status_out_q   <= in_flight[read_queue] != 0 ||
          (mz_jfe_cpl_valid_o && mz_jfe_cpl_queue_o == read_queue);
    end
  end

  a_record_out_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_read_q |-> s_axil_rdata[7:4] == 4'd0 && (!status_out_q || s_axil_rdata[3]) &&
      (!s_axil_rdata[3] || status_out_q || (mz_jfe_cpl_valid_o && mz_jfe_cpl_queue_o == status_queue_q)))
  else mz_check_pkg::fail("jfe: a_record_out_read");

  // RING ADDRESSES
  // A request and a record are formed in the cycle before they are offered, from the head or tail of
  // that cycle and from the base that is current when they are offered.
  wire [63:0] cpl_base = mz_jfe_cq_base_q[mz_jfe_cpl_queue_o*64+:64];
  wire [63:0] fetch_base = mz_jfe_sq_base_q[rdreq_queue*64+:64];

  a_cpl_from_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> (mz_jfe_cpl_addr_o - cpl_base) < 64'h40_0000)
  else mz_check_pkg::fail("jfe: a_cpl_from_base");

  a_cpl_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o && !cpl_wait |-> mz_jfe_cpl_addr_o == cpl_base + {42'd0, cq_tail_q[mz_jfe_cpl_queue_o*16+:16], 6'd0})
  else mz_check_pkg::fail("jfe: a_cpl_at_tail");

  a_fetch_at_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_rdreq_valid_o && !rdreq_wait && !rdreq_ctx |->
      mz_jfe_rdreq_addr_o == fetch_base + {42'd0, sq_fetch_q[rdreq_queue*16+:16], 6'd0})
  else mz_check_pkg::fail("jfe: a_fetch_at_index");

  // CBG CONTEXT READS
  // Worked out from the job event: a decode job that passed its checks, with CBG_EN and a group
  // below M = min(N, C) missing from CBGTI, reads one beat at CBS_ADDR + 64 ceil(C/4).
  wire [ 7:0] event_c = mz_jfe_job_desc_o[MZ_D_C+:8];
  wire [ 3:0] event_max = mz_jfe_job_desc_o[MZ_D_CBG_MAX+:4];
  wire [ 7:0] event_groups = ({4'd0, event_max} < event_c) ? {4'd0, event_max} : event_c;
  wire [15:0] event_below = (16'd1 << event_groups) - 16'd1;
  wire [ 7:0] event_cbgti = mz_jfe_job_desc_o[MZ_D_CBGTI+:8];
  wire        event_decode = mz_jfe_job_desc_o[MZ_D_OP+:2] == MZ_OP_DECODE;
  wire        event_ctx = mz_jfe_job_valid_o && mz_jfe_job_err_o == MZ_DE_NONE && event_decode &&
      mz_jfe_job_desc_o[MZ_D_CBG_EN] && ((event_cbgti & event_below[7:0]) != event_below[7:0]);
  wire [63:0] event_ctx_addr = mz_jfe_job_desc_o[MZ_D_CBS_ADDR+:64] + 64'(((event_c + 3) / 4) * 64);

  logic        ctx_expected [64];
  logic [63:0] ctx_addr     [64];
  int unsigned ctx_issued   [64];
  int unsigned ctx_answered [64];
  logic        ctx_none     [64];  // encode job, descriptor or fetch error: no context to write

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int job = 0; job < 64; job++) begin
        ctx_expected[job] <= 1'b0;
        ctx_addr[job]     <= '0;
        ctx_issued[job]   <= 0;
        ctx_answered[job] <= 0;
        ctx_none[job]     <= 1'b1;
      end
    end else begin
      if (ctx_load) begin
        ctx_issued[ctx_load_job] <= ctx_issued[ctx_load_job] + 1;
      end
      if (mz_jfe_ctx_valid_o) begin
        ctx_answered[mz_jfe_ctx_job_o] <= ctx_answered[mz_jfe_ctx_job_o] + 1;
      end
      if (mz_jfe_job_valid_o) begin
        ctx_expected[mz_jfe_job_id_o] <= event_ctx;
        ctx_addr[mz_jfe_job_id_o]     <= event_ctx_addr;
        ctx_issued[mz_jfe_job_id_o]   <= (ctx_load && ctx_load_job == mz_jfe_job_id_o) ? 1 : 0;
        ctx_answered[mz_jfe_job_id_o] <= 0;
        ctx_none[mz_jfe_job_id_o]     <= mz_jfe_job_err_o != MZ_DE_NONE || !event_decode;
      end
    end
  end

  // The read is asked for in the cycle of the job event, before the event is recorded here
  wire ctx_load_expected = (mz_jfe_job_valid_o && mz_jfe_job_id_o == ctx_load_job) ? event_ctx :
      ctx_expected[ctx_load_job];
  wire ctx_load_issued = (mz_jfe_job_valid_o && mz_jfe_job_id_o == ctx_load_job) ? 1'b0 :
      ctx_issued[ctx_load_job] != 0;

  a_ctx_read_of_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load |-> ctx_load_expected && !ctx_load_issued)
  else mz_check_pkg::fail("jfe: a_ctx_read_of_rule");

  a_ctx_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_need |-> ctx_push_ready)
  else mz_check_pkg::fail("jfe: a_ctx_queue_room");

  a_ctx_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_rdreq_valid_o && !rdreq_wait && rdreq_ctx |-> mz_jfe_rdreq_addr_o == ctx_addr[rdreq_job])
  else mz_check_pkg::fail("jfe: a_ctx_read_addr");

  a_ctx_pulse_per_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_ctx_valid_o |-> ctx_answered[mz_jfe_ctx_job_o] < ctx_issued[mz_jfe_ctx_job_o])
  else mz_check_pkg::fail("jfe: a_ctx_pulse_per_read");

  a_ctx_pulse_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ctx_load, mz_jfe_ctx_valid_o}))
  else mz_check_pkg::fail("jfe: a_ctx_pulse_known");

  // A context read is issued and answered before the job's record, exactly once when the rule asks
  a_ctx_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o |-> ctx_issued[mz_jfe_cpl_job_o] == (ctx_expected[mz_jfe_cpl_job_o] ? 1 : 0) &&
      ctx_answered[mz_jfe_cpl_job_o] == ctx_issued[mz_jfe_cpl_job_o])
  else mz_check_pkg::fail("jfe: a_ctx_before_record");

  a_cpl_ctx_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_cpl_valid_o && (ctx_none[mz_jfe_cpl_job_o] || mz_jfe_cpl_rec_o[MZ_C_STATUS+:8] == MZ_ST_FETCH_ERR) |->
      mz_jfe_cpl_ctx_o == '0)
  else mz_check_pkg::fail("jfe: a_cpl_ctx_none");

  a_cpl_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_cpl_valid_o && !mz_jfe_cpl_ready_i |=> $stable(
      mz_jfe_cpl_ctx_o
  ))
  else mz_check_pkg::fail("jfe: a_cpl_ctx_held");

  // The pulse carries the beat taken in the cycle before, with its response error
  a_ctx_pulse_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire && pending_ctx |=> mz_jfe_ctx_valid_o && mz_jfe_ctx_err_o == $past(
      mz_jfe_rd_err_i
  ))
  else mz_check_pkg::fail("jfe: a_ctx_pulse_of_beat");

  a_ctx_beat_of_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mz_jfe_ctx_valid_o |-> $past(rd_fire && pending_ctx))
  else mz_check_pkg::fail("jfe: a_ctx_beat_of_pulse");

  a_sched_without_cbg :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_jfe_job_valid_o && mz_jfe_job_err_o == MZ_DE_NONE && !mz_jfe_job_desc_o[MZ_D_CBG_EN] |-> mz_jfe_job_sched_o == event_c)
  else mz_check_pkg::fail("jfe: a_sched_without_cbg");

  c_ctx_read : cover property (@(posedge clk) disable iff (!rst_n) ctx_load);

  c_ctx_read_err :
  cover property (@(posedge clk) disable iff (!rst_n) mz_jfe_ctx_valid_o && mz_jfe_ctx_err_o);

  // COVER
  c_two_queues_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(busy) >= 2);

  c_fetch_and_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rdreq_fire && rd_fire);

  c_base_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_answer && (write_sq_base || write_cq_base) && s_axil_bresp == RESP_SLVERR);

  c_cq_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cq_refused);

endmodule

bind mz_jfe mz_jfe_checker #(
    .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
) u_jfe_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .irq                    (irq),
    .mz_jfe_rdreq_valid_o   (mz_jfe_rdreq_valid_o),
    .mz_jfe_rdreq_ready_i   (mz_jfe_rdreq_ready_i),
    .mz_jfe_rdreq_addr_o    (mz_jfe_rdreq_addr_o),
    .mz_jfe_rdreq_beats_o   (mz_jfe_rdreq_beats_o),
    .mz_jfe_rd_valid_i      (mz_jfe_rd_valid_i),
    .mz_jfe_rd_ready_o      (mz_jfe_rd_ready_o),
    .pending_valid          (pending_valid),
    .fetch_load             (fetch_load),
    .fetch_queue            (fetch_queue),
    .ctx_need               (ctx_need),
    .ctx_push_ready         (ctx_push_ready),
    .ctx_load               (ctx_load),
    .ctx_load_job           (job_id(ctx_queue, ctx_slot)),
    .mz_jfe_ctx_valid_o     (mz_jfe_ctx_valid_o),
    .mz_jfe_ctx_job_o       (mz_jfe_ctx_job_o),
    .mz_jfe_ctx_err_o       (mz_jfe_ctx_err_o),
    .mz_jfe_rd_err_i        (mz_jfe_rd_err_i),
    .pending_ctx            (pending_ctx),
    .mz_jfe_job_valid_o     (mz_jfe_job_valid_o),
    .mz_jfe_job_id_o        (mz_jfe_job_id_o),
    .mz_jfe_job_desc_o      (mz_jfe_job_desc_o),
    .mz_jfe_job_err_o       (mz_jfe_job_err_o),
    .mz_jfe_job_sched_o     (mz_jfe_job_sched_o),
    .mz_jfe_cpl_valid_o     (mz_jfe_cpl_valid_o),
    .mz_jfe_cpl_ready_i     (mz_jfe_cpl_ready_i),
    .mz_jfe_cpl_addr_o      (mz_jfe_cpl_addr_o),
    .mz_jfe_cpl_queue_o     (mz_jfe_cpl_queue_o),
    .mz_jfe_cpl_job_o       (mz_jfe_cpl_job_o),
    .mz_jfe_cpl_rec_o       (mz_jfe_cpl_rec_o),
    .mz_jfe_cpl_ctx_o       (mz_jfe_cpl_ctx_o),
    .mz_jfe_cpl_done_valid_i(mz_jfe_cpl_done_valid_i),
    .mz_jfe_cpl_done_queue_i(mz_jfe_cpl_done_queue_i),
    .busy                   (busy),
    .mz_jfe_sq_base_q       (sq_base_unused),
    .sq_head                (sq_head_unused),
    .sq_fetch               (sq_fetch),
    .mz_jfe_sq_size_q       (sq_size_unused),
    .mz_jfe_cq_base_q       (cq_base_unused),
    .mz_jfe_cq_tail_q       (cq_tail_unused),
    .mz_jfe_cq_size_q       (cq_size_unused),
    .enable                 (enable),
    .halted                 (halted)
);
