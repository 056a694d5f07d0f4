// Handshake, register, ring address and completion-order assertions for mz_jfe.
module mz_jfe_checker #(
    parameter int JOBS_PER_QUEUE = 4
) (
    input logic         clk,
    input logic         rst_n,

    // AXI4-LITE SLAVE
    input logic         awvalid,
    input logic         awready,
    input logic [ 11:0] awaddr,
    input logic         wvalid,
    input logic         wready,
    input logic         bvalid,
    input logic         bready,
    input logic [  1:0] bresp,
    input logic         arvalid,
    input logic         arready,
    input logic         rvalid,
    input logic         rready,
    input logic [ 31:0] rdata,
    input logic [  7:0] irq,

    // DESCRIPTOR FETCH
    input logic         rdreq_valid,
    input logic         rdreq_ready,
    input logic [ 63:0] rdreq_addr,
    input logic [ 15:0] rdreq_beats,
    input logic         rd_valid,
    input logic         rd_ready,
    input logic         fetch_pending,
    input logic         fetch_load,
    input logic [  2:0] fetch_queue,
    input logic         ctx_need,
    input logic         ctx_room,
    input logic         ctx_load,
    input logic [  5:0] ctx_load_job,
    input logic         ctx_valid,
    input logic [  5:0] ctx_job,
    input logic         ctx_err,
    input logic         rd_err,
    input logic         rd_ctx,

    // JOB EVENTS AND COMPLETION
    input logic         job_valid,
    input logic [  5:0] job_id,
    input logic [511:0] job_desc,
    input logic [  7:0] job_err,
    input logic [  7:0] job_sched,
    input logic         cpl_valid,
    input logic         cpl_ready,
    input logic [ 63:0] cpl_addr,
    input logic [  2:0] cpl_queue,
    input logic [  5:0] cpl_job,
    input logic [511:0] cpl_rec,
    input logic [392:0] cpl_ctx,
    input logic         cpl_done_valid,
    input logic [  2:0] cpl_done_queue,
    input logic [  7:0] busy,

    // QUEUE REGISTERS
    input logic [511:0] sq_base,
    input logic [127:0] sq_head,
    input logic [511:0] cq_base,
    input logic [127:0] cq_tail,
    input logic [127:0] cq_size,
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

  wire rdreq_fire = rdreq_valid && rdreq_ready;
  wire rd_fire = rd_valid && rd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !awready && !wready && !bvalid && !arready && !rvalid && !rdreq_valid && !rd_ready &&
      !job_valid && !cpl_valid && irq == 8'd0)
  else mz_check_pkg::fail("jfe: a_quiet_in_reset");

  // AXI4-LITE
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else mz_check_pkg::fail("jfe: a_b_held");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata))
  else mz_check_pkg::fail("jfe: a_r_held");

  a_one_transaction :
  assert property (@(posedge clk) disable iff (!rst_n) !(rvalid && bvalid))
  else mz_check_pkg::fail("jfe: a_one_transaction");

  // DESCRIPTOR FETCH
  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid && !rdreq_ready |=> rdreq_valid && $stable(rdreq_addr))
  else mz_check_pkg::fail("jfe: a_rdreq_held");

  a_rdreq_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rdreq_valid |-> rdreq_beats == 16'd1)
  else mz_check_pkg::fail("jfe: a_rdreq_one_beat");

  a_rdreq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rdreq_valid |-> rdreq_addr[5:0] == 6'd0)
  else mz_check_pkg::fail("jfe: a_rdreq_aligned");

  a_beat_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready |-> fetch_pending)
  else mz_check_pkg::fail("jfe: a_beat_has_fetch");

  // JOB EVENTS
  a_job_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_id[2:0] < JOBS_PER_QUEUE)
  else mz_check_pkg::fail("jfe: a_job_slot_in_table");

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({job_valid, cpl_valid, cpl_done_valid}))
  else mz_check_pkg::fail("jfe: a_job_known");

  // COMPLETION RECORDS
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable({cpl_addr, cpl_queue, cpl_job, cpl_rec}))
  else mz_check_pkg::fail("jfe: a_cpl_held");

  a_cpl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_addr[5:0] == 6'd0)
  else mz_check_pkg::fail("jfe: a_cpl_aligned");

  a_cpl_queue_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_rec[50:48] == cpl_queue && cpl_job[5:3] == cpl_queue)
  else mz_check_pkg::fail("jfe: a_cpl_queue_field");

  a_cpl_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_rec[7:0] <= 8'd6)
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
      if (job_valid) begin
        fetched_slot[job_id[5:3]] <= (fetched_slot[job_id[5:3]] + 1) % JOBS_PER_QUEUE;
        events[job_id[5:3]]       <= events[job_id[5:3]] + 1;
      end
      if (cpl_fire) begin
        written_slot[cpl_queue] <= (written_slot[cpl_queue] + 1) % JOBS_PER_QUEUE;
        issued[cpl_queue]       <= issued[cpl_queue] + 1;
      end
      for (int q = 0; q < NQ; q++) begin
        in_flight[q] <= in_flight[q] + ((cpl_fire && cpl_queue == q) ? 1 : 0) -
            ((cpl_done_valid && cpl_done_queue == q) ? 1 : 0);
      end
    end
  end

  a_job_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_id[2:0] == fetched_slot[job_id[5:3]])
  else mz_check_pkg::fail("jfe: a_job_slot_order");

  a_cpl_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_job[2:0] == written_slot[cpl_queue])
  else mz_check_pkg::fail("jfe: a_cpl_slot_order");

  a_cpl_after_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> issued[cpl_queue] < events[cpl_queue])
  else mz_check_pkg::fail("jfe: a_cpl_after_job");

  a_one_record_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_fire |-> in_flight[cpl_queue] == 0)
  else mz_check_pkg::fail("jfe: a_one_record_per_queue");

  a_done_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_valid |-> in_flight[cpl_done_queue] == 1)
  else mz_check_pkg::fail("jfe: a_done_has_record");

  a_busy_while_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> busy[cpl_queue])
  else mz_check_pkg::fail("jfe: a_busy_while_in_flight");

  // RECORDS IN QUEUE ORDER
  // A record names the oldest job event of its queue whose record was not yet taken, with that job's
  // tag and cookie (both zero after a fetch error, as in the event).
  localparam int DEPTH = 8;

  logic [ 5:0] order_job   [NQ][DEPTH];
  logic [23:0] order_ident [NQ][DEPTH];
  int unsigned order_read  [NQ];
  int unsigned order_count [NQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        order_read[q]  <= 0;
        order_count[q] <= 0;
      end
    end else begin
      if (job_valid) begin
        order_job[job_id[5:3]][(order_read[job_id[5:3]] + order_count[job_id[5:3]]) % DEPTH] <= job_id;
        order_ident[job_id[5:3]][(order_read[job_id[5:3]] + order_count[job_id[5:3]]) % DEPTH] <=
            {job_desc[D_TAG+:8], job_desc[D_COOKIE+:16]};
      end
      if (cpl_fire) begin
        order_read[cpl_queue] <= (order_read[cpl_queue] + 1) % DEPTH;
      end
      for (int q = 0; q < NQ; q++) begin
        order_count[q] <= order_count[q] + ((job_valid && job_id[5:3] == q) ? 1 : 0) -
            ((cpl_fire && cpl_queue == q) ? 1 : 0);
      end
    end
  end

  a_cpl_oldest_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> order_count[cpl_queue] != 0 &&
      cpl_job == order_job[cpl_queue][order_read[cpl_queue]] &&
      {cpl_rec[C_TAG+:8], cpl_rec[C_COOKIE+:16]} == order_ident[cpl_queue][order_read[cpl_queue]])
  else mz_check_pkg::fail("jfe: a_cpl_oldest_job");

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
      if (awvalid && awready) begin
        write_addr <= awaddr;
      end
      bvalid_q     <= bvalid;
      enable_q     <= enable;
      busy_q       <= busy;
      sq_base_q    <= sq_base;
      cq_base_q    <= cq_base;
      sq_head_q    <= sq_head;
      cq_tail_q    <= cq_tail;
      cq_size_q    <= cq_size;
      halted_q     <= halted;
      done_q       <= cpl_done_valid;
      done_queue_q <= cpl_done_queue;
      rdreq_wait   <= rdreq_valid && !rdreq_ready;
      cpl_wait     <= cpl_valid && !cpl_ready;
      for (int q = 0; q < NQ; q++) begin
        record_out_q[q] <= in_flight[q] != 0 || (cpl_valid && cpl_queue == q);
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

  wire       write_answer = bvalid && !bvalid_q;
  wire [2:0] write_queue = write_addr[8:6] - 3'd4;
  wire       write_to_queue = (write_addr[11:8] == 4'h1) || (write_addr[11:8] == 4'h2);
  wire       write_sq_base = write_to_queue && (write_addr[5:0] == 6'h00 || write_addr[5:0] == 6'h04);
  wire       write_cq_base = write_to_queue && (write_addr[5:0] == 6'h14 || write_addr[5:0] == 6'h18);
  wire       write_cq_tail = write_to_queue && (write_addr[5:0] == 6'h24);
  wire       write_cq_size = write_to_queue && (write_addr[5:0] == 6'h1C);
  wire       write_cq_ring = write_cq_tail || write_cq_size;
  wire       base_closed = enable_q[write_queue] || busy_q[write_queue];

  a_base_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && (write_sq_base || write_cq_base) && base_closed |->
      bresp == RESP_SLVERR && sq_base == sq_base_q && cq_base == cq_base_q)
  else mz_check_pkg::fail("jfe: a_base_refused");

  a_base_taken_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && !((write_sq_base || write_cq_base) && base_closed) && !write_cq_ring |->
      bresp == RESP_OKAY)
  else mz_check_pkg::fail("jfe: a_base_taken_okay");

  a_bresp_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bvalid_q |-> $stable(bresp))
  else mz_check_pkg::fail("jfe: a_bresp_held");

  generate
    for (genvar q = 0; q < NQ; q++) begin : g_base
      a_sq_base_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          sq_base[q*64+:64] != sq_base_q[q*64+:64] |->
          write_answer && write_sq_base && write_queue == q && !base_closed)
      else mz_check_pkg::fail("jfe: a_sq_base_by_write");

      a_cq_base_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          cq_base[q*64+:64] != cq_base_q[q*64+:64] |->
          write_answer && write_cq_base && write_queue == q && !base_closed)
      else mz_check_pkg::fail("jfe: a_cq_base_by_write");
    end
  endgenerate

  // CQ_TAIL AND CQ_SIZE WRITES
  // A write that a disabled queue, idle or halted, would take is refused while a record of the queue
  // is out. A record's response advances CQ_TAIL by one, so a tail written after the record's AW
  // would be moved on past a slot that holds no record.
  wire ring_open = !enable_q[write_queue] && (!busy_q[write_queue] || halted_q[write_queue]);
  wire cq_refused = write_answer && write_cq_ring && bresp == RESP_SLVERR;
  wire tail_taken = write_answer && write_cq_tail && bresp == RESP_OKAY && ring_open;
  wire advance_of_write = done_q && done_queue_q == write_queue;

  a_cq_out_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && write_cq_ring && ring_open && record_out_q[write_queue] |->
      bresp == RESP_SLVERR)
  else mz_check_pkg::fail("jfe: a_cq_out_refused");

  a_cq_closed_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_answer && write_cq_ring && !ring_open |-> bresp == RESP_OKAY)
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
      refused_out_q   <= record_out_q[write_queue] || (cpl_valid && cpl_queue == write_queue);
      refused_queue_q <= write_queue;
    end
  end

  a_cq_refused_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused_q |-> refused_out_q || in_flight[refused_queue_q] != 0 ||
      (cpl_valid && cpl_queue == refused_queue_q))
  else mz_check_pkg::fail("jfe: a_cq_refused_out");

  a_cq_refused_open :
  assert property (@(posedge clk) disable iff (!rst_n) cq_refused |-> ring_open)
  else mz_check_pkg::fail("jfe: a_cq_refused_open");

  a_cq_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_refused |-> cq_size == cq_size_q &&
      (cq_tail[write_queue*16+:16] == cq_tail_q[write_queue*16+:16] || advance_of_write))
  else mz_check_pkg::fail("jfe: a_cq_refused_unchanged");

  // The tail a record's response advances was not written after that record's AW
  logic [NQ-1:0] tail_written_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_written_out <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cpl_done_valid && cpl_done_queue == q) begin
          tail_written_out[q] <= 1'b0;
        end else if (tail_taken && write_queue == q && record_out_q[q]) begin
          tail_written_out[q] <= 1'b1;
        end
      end
    end
  end

  a_record_keeps_written_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_valid |-> !tail_written_out[cpl_done_queue] &&
      !(tail_taken && write_queue == cpl_done_queue && record_out_q[cpl_done_queue]))
  else mz_check_pkg::fail("jfe: a_record_keeps_written_tail");

  generate
    for (genvar q = 0; q < NQ; q++) begin : g_cq_ring
      a_cq_tail_by_write_or_record :
      assert property (@(posedge clk) disable iff (!rst_n)
          cq_tail[q*16+:16] != cq_tail_q[q*16+:16] |->
          (tail_taken && write_queue == q) || (done_q && done_queue_q == q))
      else mz_check_pkg::fail("jfe: a_cq_tail_by_write_or_record");

      a_cq_size_by_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          cq_size[q*16+:16] != cq_size_q[q*16+:16] |->
          write_answer && write_cq_size && write_queue == q && bresp == RESP_OKAY && ring_open)
      else mz_check_pkg::fail("jfe: a_cq_size_by_write");
    end
  endgenerate

  // RING ADDRESSES
  // A request and a record are formed in the cycle before they are offered, from the head or tail of
  // that cycle and from the base that is current when they are offered.
  wire [63:0] cpl_base = cq_base[cpl_queue*64+:64];
  wire [63:0] fetch_base = sq_base[rdreq_queue*64+:64];

  a_cpl_from_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> (cpl_addr - cpl_base) < 64'h40_0000)
  else mz_check_pkg::fail("jfe: a_cpl_from_base");

  a_cpl_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_wait |-> cpl_addr == cpl_base + {42'd0, cq_tail_q[cpl_queue*16+:16], 6'd0})
  else mz_check_pkg::fail("jfe: a_cpl_at_tail");

  a_fetch_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid && !rdreq_wait && !rdreq_ctx |->
      rdreq_addr == fetch_base + {42'd0, sq_head_q[rdreq_queue*16+:16], 6'd0})
  else mz_check_pkg::fail("jfe: a_fetch_at_head");

  // CBG CONTEXT READS
  // Worked out from the job event: a decode job that passed its checks, with CBG_EN and a group
  // below M = min(N, C) missing from CBGTI, reads one beat at CBS_ADDR + 64 ceil(C/4).
  wire [ 7:0] event_c = job_desc[MZ_D_C+:8];
  wire [ 3:0] event_max = job_desc[MZ_D_CBG_MAX+:4];
  wire [ 7:0] event_groups = ({4'd0, event_max} < event_c) ? {4'd0, event_max} : event_c;
  wire [15:0] event_below = (16'd1 << event_groups) - 16'd1;
  wire [ 7:0] event_cbgti = job_desc[MZ_D_CBGTI+:8];
  wire        event_decode = job_desc[MZ_D_OP+:2] == MZ_OP_DECODE;
  wire        event_ctx = job_valid && job_err == MZ_DE_NONE && event_decode &&
      job_desc[MZ_D_CBG_EN] && ((event_cbgti & event_below[7:0]) != event_below[7:0]);
  wire [63:0] event_ctx_addr = job_desc[MZ_D_CBS_ADDR+:64] + 64'(((event_c + 3) / 4) * 64);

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
      if (ctx_valid) begin
        ctx_answered[ctx_job] <= ctx_answered[ctx_job] + 1;
      end
      if (job_valid) begin
        ctx_expected[job_id] <= event_ctx;
        ctx_addr[job_id]     <= event_ctx_addr;
        ctx_issued[job_id]   <= (ctx_load && ctx_load_job == job_id) ? 1 : 0;
        ctx_answered[job_id] <= 0;
        ctx_none[job_id]     <= job_err != MZ_DE_NONE || !event_decode;
      end
    end
  end

  // The read is asked for in the cycle of the job event, before the event is recorded here
  wire ctx_load_expected = (job_valid && job_id == ctx_load_job) ? event_ctx :
      ctx_expected[ctx_load_job];
  wire ctx_load_issued = (job_valid && job_id == ctx_load_job) ? 1'b0 :
      ctx_issued[ctx_load_job] != 0;

  a_ctx_read_of_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load |-> ctx_load_expected && !ctx_load_issued)
  else mz_check_pkg::fail("jfe: a_ctx_read_of_rule");

  a_ctx_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_need |-> ctx_room)
  else mz_check_pkg::fail("jfe: a_ctx_queue_room");

  a_ctx_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid && !rdreq_wait && rdreq_ctx |-> rdreq_addr == ctx_addr[rdreq_job])
  else mz_check_pkg::fail("jfe: a_ctx_read_addr");

  a_ctx_pulse_per_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> ctx_answered[ctx_job] < ctx_issued[ctx_job])
  else mz_check_pkg::fail("jfe: a_ctx_pulse_per_read");

  a_ctx_pulse_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ctx_load, ctx_valid}))
  else mz_check_pkg::fail("jfe: a_ctx_pulse_known");

  // A context read is issued and answered before the job's record, exactly once when the rule asks
  a_ctx_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> ctx_issued[cpl_job] == (ctx_expected[cpl_job] ? 1 : 0) &&
      ctx_answered[cpl_job] == ctx_issued[cpl_job])
  else mz_check_pkg::fail("jfe: a_ctx_before_record");

  a_cpl_ctx_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (ctx_none[cpl_job] || cpl_rec[MZ_C_STATUS+:8] == MZ_ST_FETCH_ERR) |->
      cpl_ctx == '0)
  else mz_check_pkg::fail("jfe: a_cpl_ctx_none");

  a_cpl_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> $stable(cpl_ctx))
  else mz_check_pkg::fail("jfe: a_cpl_ctx_held");

  // The pulse carries the beat taken in the cycle before, with its response error
  a_ctx_pulse_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire && rd_ctx |=> ctx_valid && ctx_err == $past(rd_err))
  else mz_check_pkg::fail("jfe: a_ctx_pulse_of_beat");

  a_ctx_beat_of_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> $past(rd_fire && rd_ctx))
  else mz_check_pkg::fail("jfe: a_ctx_beat_of_pulse");

  a_sched_without_cbg :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_err == MZ_DE_NONE && !job_desc[MZ_D_CBG_EN] |-> job_sched == event_c)
  else mz_check_pkg::fail("jfe: a_sched_without_cbg");

  c_ctx_read : cover property (@(posedge clk) disable iff (!rst_n) ctx_load);

  c_ctx_read_err : cover property (@(posedge clk) disable iff (!rst_n) ctx_valid && ctx_err);

  // COVER
  c_two_queues_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(busy) >= 2);

  c_fetch_and_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rdreq_fire && rd_fire);

  c_base_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_answer && (write_sq_base || write_cq_base) && bresp == RESP_SLVERR);

  c_cq_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cq_refused);

endmodule

bind mz_jfe mz_jfe_checker #(
    .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
) u_jfe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (s_axil_awvalid),
    .awready       (s_axil_awready),
    .awaddr        (s_axil_awaddr),
    .wvalid        (s_axil_wvalid),
    .wready        (s_axil_wready),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
    .bresp         (s_axil_bresp),
    .arvalid       (s_axil_arvalid),
    .arready       (s_axil_arready),
    .rvalid        (s_axil_rvalid),
    .rready        (s_axil_rready),
    .rdata         (s_axil_rdata),
    .irq           (irq),
    .rdreq_valid   (mz_jfe_rdreq_valid_o),
    .rdreq_ready   (mz_jfe_rdreq_ready_i),
    .rdreq_addr    (mz_jfe_rdreq_addr_o),
    .rdreq_beats   (mz_jfe_rdreq_beats_o),
    .rd_valid      (mz_jfe_rd_valid_i),
    .rd_ready      (mz_jfe_rd_ready_o),
    .fetch_pending (pending_valid),
    .fetch_load    (fetch_load),
    .fetch_queue   (fetch_queue),
    .ctx_need      (ctx_need),
    .ctx_room      (ctx_push_ready),
    .ctx_load      (ctx_load),
    .ctx_load_job  (job_id(ctx_queue, ctx_slot)),
    .ctx_valid     (mz_jfe_ctx_valid_o),
    .ctx_job       (mz_jfe_ctx_job_o),
    .ctx_err       (mz_jfe_ctx_err_o),
    .rd_err        (mz_jfe_rd_err_i),
    .rd_ctx        (pending_ctx),
    .job_valid     (mz_jfe_job_valid_o),
    .job_id        (mz_jfe_job_id_o),
    .job_desc      (mz_jfe_job_desc_o),
    .job_err       (mz_jfe_job_err_o),
    .job_sched     (mz_jfe_job_sched_o),
    .cpl_valid     (mz_jfe_cpl_valid_o),
    .cpl_ready     (mz_jfe_cpl_ready_i),
    .cpl_addr      (mz_jfe_cpl_addr_o),
    .cpl_queue     (mz_jfe_cpl_queue_o),
    .cpl_job       (mz_jfe_cpl_job_o),
    .cpl_rec       (mz_jfe_cpl_rec_o),
    .cpl_ctx       (mz_jfe_cpl_ctx_o),
    .cpl_done_valid(mz_jfe_cpl_done_valid_i),
    .cpl_done_queue(mz_jfe_cpl_done_queue_i),
    .busy          (busy),
    .sq_base       (sq_base_unused),
    .sq_head       (sq_head),
    .cq_base       (cq_base_unused),
    .cq_tail       (cq_tail_unused),
    .cq_size       (cq_size_unused),
    .enable        (enable),
    .halted        (halted)
);
