// Handshake, register-port and completion-order assertions for mz_jfe.
module mz_jfe_checker #(
    parameter int JOBS_PER_QUEUE = 4
) (
    input logic         clk,
    input logic         rst_n,

    // AXI4-LITE SLAVE
    input logic         awvalid,
    input logic         awready,
    input logic         wvalid,
    input logic         wready,
    input logic         bvalid,
    input logic         bready,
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

    // JOB EVENTS AND COMPLETION
    input logic         job_valid,
    input logic [  5:0] job_id,
    input logic         cpl_valid,
    input logic         cpl_ready,
    input logic [ 63:0] cpl_addr,
    input logic [  2:0] cpl_queue,
    input logic [  5:0] cpl_job,
    input logic [511:0] cpl_rec,
    input logic         cpl_done_valid,
    input logic [  2:0] cpl_done_queue,
    input logic [  7:0] busy
);

  localparam int NQ = 8;

  wire rdreq_fire = rdreq_valid && rdreq_ready;
  wire rd_fire = rd_valid && rd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !awready && !wready && !bvalid && !arready && !rvalid && !rdreq_valid && !rd_ready &&
      !job_valid && !cpl_valid && irq == 8'd0);

  // AXI4-LITE
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata));

  a_one_transaction :
  assert property (@(posedge clk) disable iff (!rst_n) !(rvalid && bvalid));

  // DESCRIPTOR FETCH
  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid && !rdreq_ready |=> rdreq_valid && $stable(rdreq_addr));

  a_rdreq_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rdreq_valid |-> rdreq_beats == 16'd1);

  a_rdreq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rdreq_valid |-> rdreq_addr[5:0] == 6'd0);

  a_beat_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready |-> fetch_pending);

  // JOB EVENTS
  a_job_slot_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_id[2:0] < JOBS_PER_QUEUE);

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({job_valid, cpl_valid, cpl_done_valid}));

  // COMPLETION RECORDS
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable({cpl_addr, cpl_queue, cpl_job, cpl_rec}));

  a_cpl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_addr[5:0] == 6'd0);

  a_cpl_queue_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_rec[50:48] == cpl_queue && cpl_job[5:3] == cpl_queue);

  a_cpl_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_rec[7:0] <= 8'd6);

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
      job_valid |-> job_id[2:0] == fetched_slot[job_id[5:3]]);

  a_cpl_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_job[2:0] == written_slot[cpl_queue]);

  a_cpl_after_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> issued[cpl_queue] < events[cpl_queue]);

  a_one_record_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_fire |-> in_flight[cpl_queue] == 0);

  a_done_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_valid |-> in_flight[cpl_done_queue] == 1);

  a_busy_while_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> busy[cpl_queue]);

  // COVER
  c_two_queues_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(busy) >= 2);

  c_fetch_and_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rdreq_fire && rd_fire);

endmodule

bind mz_jfe mz_jfe_checker #(
    .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
) u_jfe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (s_axil_awvalid),
    .awready       (s_axil_awready),
    .wvalid        (s_axil_wvalid),
    .wready        (s_axil_wready),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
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
    .job_valid     (mz_jfe_job_valid_o),
    .job_id        (mz_jfe_job_id_o),
    .cpl_valid     (mz_jfe_cpl_valid_o),
    .cpl_ready     (mz_jfe_cpl_ready_i),
    .cpl_addr      (mz_jfe_cpl_addr_o),
    .cpl_queue     (mz_jfe_cpl_queue_o),
    .cpl_job       (mz_jfe_cpl_job_o),
    .cpl_rec       (mz_jfe_cpl_rec_o),
    .cpl_done_valid(mz_jfe_cpl_done_valid_i),
    .cpl_done_queue(mz_jfe_cpl_done_queue_i),
    .busy          (busy)
);
