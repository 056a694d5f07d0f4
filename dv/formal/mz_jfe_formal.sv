// Formal harness of mz_jfe: completion records of each queue in the order of its job events.
module mz_jfe_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         awvalid,
    input wire [ 11:0] awaddr,
    input wire         wvalid,
    input wire [ 31:0] wdata,
    input wire [  3:0] wstrb,
    input wire         bready,
    input wire         arvalid,
    input wire [ 11:0] araddr,
    input wire         rready,
    input wire         rdreq_ready,
    input wire         rd_valid,
    input wire [511:0] rd_data,
    input wire         rd_err,
    input wire         done_valid,
    input wire [  5:0] done_job,
    input wire [511:0] done_rec,
    input wire [392:0] done_ctx,
    input wire         enc_done_valid,
    input wire [  5:0] enc_done_job,
    input wire [511:0] enc_done_rec,
    input wire         cpl_ready,
    input wire         cpl_done_valid,
    input wire [  2:0] cpl_done_queue,
    input wire         cpl_done_err,
    input wire [  7:0] drain_valid,
    input wire [ 63:0] drain_tag,
    input wire         held,
    input wire [  7:0] held_tag,
    input wire         closed
);

  localparam JOBS = 2;
  localparam QUEUES = 2;
  localparam SLOTS = QUEUES * JOBS;

  wire         awready;
  wire         wready;
  wire         bvalid;
  wire [  1:0] bresp;
  wire         arready;
  wire         rvalid;
  wire [ 31:0] rdata;
  wire [  1:0] rresp;
  wire [  7:0] irq;
  wire         rdreq_valid;
  wire [ 63:0] rdreq_addr;
  wire [ 15:0] rdreq_beats;
  wire         rdreq_first;
  wire         rd_ready;
  wire         job_valid;
  wire [  5:0] job_id;
  wire [  7:0] job_err;
  wire [511:0] job_desc;
  wire [  7:0] abort;
  wire         stop;
  wire         discard;
  wire         drain_clear;
  wire [  2:0] drain_index;
  wire         done_ready;
  wire         enc_done_ready;
  wire         cpl_valid;
  wire [ 63:0] cpl_addr;
  wire [  2:0] cpl_queue;
  wire [  5:0] cpl_job;
  wire [511:0] cpl_rec;
  wire [  7:0] job_sched;
  wire         ctx_valid;
  wire [  5:0] ctx_job;
  wire         ctx_err;
  wire [319:0] ctx_rec;
  wire [392:0] cpl_ctx;

  mz_jfe #(
      .JOBS_PER_QUEUE(JOBS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (awvalid),
      .s_axil_awready         (awready),
      .s_axil_awaddr          (awaddr),
      .s_axil_awprot          (3'd0),
      .s_axil_wvalid          (wvalid),
      .s_axil_wready          (wready),
      .s_axil_wdata           (wdata),
      .s_axil_wstrb           (wstrb),
      .s_axil_bvalid          (bvalid),
      .s_axil_bready          (bready),
      .s_axil_bresp           (bresp),
      .s_axil_arvalid         (arvalid),
      .s_axil_arready         (arready),
      .s_axil_araddr          (araddr),
      .s_axil_arprot          (3'd0),
      .s_axil_rvalid          (rvalid),
      .s_axil_rready          (rready),
      .s_axil_rdata           (rdata),
      .s_axil_rresp           (rresp),
      .irq                    (irq),
      .mz_jfe_rdreq_valid_o   (rdreq_valid),
      .mz_jfe_rdreq_ready_i   (rdreq_ready),
      .mz_jfe_rdreq_addr_o    (rdreq_addr),
      .mz_jfe_rdreq_beats_o   (rdreq_beats),
      .mz_jfe_rdreq_first_o   (rdreq_first),
      .mz_jfe_rd_valid_i      (rd_valid),
      .mz_jfe_rd_ready_o      (rd_ready),
      .mz_jfe_rd_data_i       (rd_data),
      .mz_jfe_rd_err_i        (rd_err),
      .mz_jfe_rd_last_i       (1'b1),
      .mz_jfe_job_valid_o     (job_valid),
      .mz_jfe_job_id_o        (job_id),
      .mz_jfe_job_err_o       (job_err),
      .mz_jfe_job_desc_o      (job_desc),
      .mz_jfe_job_sched_o     (job_sched),
      .mz_jfe_ctx_valid_o     (ctx_valid),
      .mz_jfe_ctx_job_o       (ctx_job),
      .mz_jfe_ctx_err_o       (ctx_err),
      .mz_jfe_ctx_rec_o       (ctx_rec),
      .mz_jfe_abort_o         (abort),
      .mz_jfe_stop_o          (stop),
      .mz_jfe_discard_o       (discard),
      .mz_jfe_drain_clear_o   (drain_clear),
      .mz_jfe_drain_index_o   (drain_index),
      .mz_jfe_done_valid_i    (done_valid),
      .mz_jfe_done_ready_o    (done_ready),
      .mz_jfe_done_job_i      (done_job),
      .mz_jfe_done_rec_i      (done_rec),
      .mz_jfe_done_ctx_i      (done_ctx),
      .mz_jfe_enc_done_valid_i(enc_done_valid),
      .mz_jfe_enc_done_ready_o(enc_done_ready),
      .mz_jfe_enc_done_job_i  (enc_done_job),
      .mz_jfe_enc_done_rec_i  (enc_done_rec),
      .mz_jfe_cpl_valid_o     (cpl_valid),
      .mz_jfe_cpl_ready_i     (cpl_ready),
      .mz_jfe_cpl_addr_o      (cpl_addr),
      .mz_jfe_cpl_queue_o     (cpl_queue),
      .mz_jfe_cpl_job_o       (cpl_job),
      .mz_jfe_cpl_rec_o       (cpl_rec),
      .mz_jfe_cpl_ctx_o       (cpl_ctx),
      .mz_jfe_cpl_done_valid_i(cpl_done_valid),
      .mz_jfe_cpl_done_queue_i(cpl_done_queue),
      .mz_jfe_cpl_done_err_i  (cpl_done_err),
      .mz_jfe_drain_valid_i   (drain_valid),
      .mz_jfe_drain_tag_i     (drain_tag),
      .mz_jfe_drain_count_i   (128'd0),
      .mz_jfe_held_i          (held),
      .mz_jfe_held_tag_i      (held_tag),
      .mz_jfe_closed_i        (closed),
      .mz_jfe_cbw_valid_i     (1'b0),
      .mz_jfe_cbw_pass_i      (1'b0),
      .mz_jfe_cbw_aborted_i   (1'b0),
      .mz_jfe_wb_valid_i      (1'b0),
      .mz_jfe_wb_rd_err_i     (1'b0),
      .mz_jfe_wb_wr_err_i     (1'b0),
      .mz_jfe_werr_valid_i    (1'b0),
      .mz_jfe_axi_err_i       (2'd0),
      .mz_jfe_dma_idle_i      (1'b1),
      .mz_jfe_dsp_idle_i      (1'b1),
      .mz_jfe_rrc_idle_i      (1'b1),
      .mz_jfe_hcb_idle_i      (1'b1),
      .mz_jfe_tbm_idle_i      (1'b1),
      .mz_jfe_opk_idle_i      (1'b1),
      .mz_jfe_eng_idle_i      (1'b1),
      .mz_jfe_enc_idle_i      (1'b1),
      .mz_jfe_rmt_idle_i      (1'b1)
  );

  wire rdreq_fire = rdreq_valid && rdreq_ready;
  wire rd_fire = rd_valid && rd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;
  wire enc_done_fire = enc_done_valid && enc_done_ready;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // ENVIRONMENT
  // Software writes the global registers and those of queues 0 and 1 only. The DMA returns one beat
  // per request taken, in order. A unit reports a job done once, after its job event and only for a
  // job without a descriptor error, the encoder holding its report until taken. The packer answers
  // a queue's record once, after taking it.
  reg [2:0] reads_open_q;
  reg [SLOTS-1:0] running_q;  // job given to a unit, done not yet reported
  reg [SLOTS-1:0] encode_q;
  reg             enc_wait_q;
  reg [5:0]       enc_wait_job_q;
  reg [QUEUES-1:0] record_open_q;

  wire [1:0] done_slot = {done_job[3], done_job[0]};
  wire [1:0] enc_done_slot = {enc_done_job[3], enc_done_job[0]};

  always @(*) begin
    assume(awaddr[11:8] == 4'h0 || (awaddr[11:8] == 4'h1 && awaddr[7] == 1'b0));
    if (rd_valid) begin
      assume(reads_open_q != 3'd0);
    end
    if (done_valid) begin
      assume(done_job[5:4] == 2'd0 && done_job[2:1] == 2'd0);
      assume(running_q[done_slot] && !encode_q[done_slot]);
    end
    if (enc_done_valid) begin
      assume(enc_done_job[5:4] == 2'd0 && enc_done_job[2:1] == 2'd0);
      assume(running_q[enc_done_slot] && encode_q[enc_done_slot]);
    end
    if (started && enc_wait_q) begin
      assume(enc_done_valid && enc_done_job == enc_wait_job_q);
    end
    if (cpl_done_valid) begin
      assume(cpl_done_queue < QUEUES && record_open_q[cpl_done_queue]);
    end
  end

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q   <= 3'd0;
      running_q      <= {SLOTS{1'b0}};
      encode_q       <= {SLOTS{1'b0}};
      enc_wait_q     <= 1'b0;
      enc_wait_job_q <= 6'd0;
      record_open_q  <= {QUEUES{1'b0}};
    end else begin
      reads_open_q   <= reads_open_q + {2'd0, rdreq_fire} - {2'd0, rd_fire};
      enc_wait_q     <= enc_done_valid && !enc_done_ready;
      enc_wait_job_q <= enc_done_job;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (job_valid && job_id[5:4] == 2'd0 && {job_id[3], job_id[0]} == slot && job_err == 8'd0) begin
          running_q[slot] <= 1'b1;
          encode_q[slot]  <= (job_desc[257:256] != 2'd0);
        end
        if ((done_valid && done_slot == slot) || (enc_done_fire && enc_done_slot == slot)) begin
          running_q[slot] <= 1'b0;
        end
      end
      if (cpl_fire && cpl_queue < QUEUES) begin
        record_open_q[cpl_queue] <= 1'b1;
      end
      if (cpl_done_valid) begin
        record_open_q[cpl_done_queue] <= 1'b0;
      end
    end
  end

  // ORDER MODEL
  // The job events of each queue in a FIFO of two: job number and the tag and cookie of the descriptor.
  reg [ 1:0] order_count_q[0:QUEUES-1];
  reg        order_read_q [0:QUEUES-1];
  reg [29:0] order_entry_q[0:QUEUES-1][0:JOBS-1];

  integer queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        order_count_q[queue] <= 2'd0;
        order_read_q[queue]  <= 1'b0;
      end
    end else begin
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        if (job_valid && job_id[5:3] == queue) begin
          order_entry_q[queue][order_read_q[queue] ^ order_count_q[queue][0]] <=
              {job_id, job_desc[271:264], job_desc[511:496]};
        end
        if (cpl_fire && cpl_queue == queue) begin
          order_read_q[queue] <= !order_read_q[queue];
        end
        order_count_q[queue] <= order_count_q[queue] + {1'b0, job_valid && job_id[5:3] == queue} -
            {1'b0, cpl_fire && cpl_queue == queue};
      end
    end
  end

  wire [29:0] order_head = order_entry_q[cpl_queue[0]][order_read_q[cpl_queue[0]]];

  // INTERNALS
  // Connected by the proof script to the job table, the fetch FIFO and the descriptor stage.
  wire [ 31:0] probe_count;  // four bits per queue
  wire [  7:0] probe_alloc;
  wire [  7:0] probe_retire;
  wire [ 15:0] probe_fetched;
  wire [ 83:0] probe_fifo_mem;  // 21 bits per entry: context read, queue, slot and ring index
  (* keep *) wire [  7:0] probe_cpl_busy;
  (* keep *) wire [  7:0] probe_enable;
  (* keep *) wire [ 15:0] probe_occ;
  (* keep *) wire [ 15:0] probe_done;
  (* keep *) wire [127:0] probe_tag;
  (* keep *) wire [127:0] probe_err;
  (* keep *) wire [255:0] probe_cookie;
  (* keep *) wire [  2:0] probe_fifo_count;
  (* keep *) wire [  1:0] probe_fifo_write;
  (* keep *) wire [  1:0] probe_fifo_read;
  (* keep *) wire         probe_fifo_ready;
  (* keep *) wire         probe_desc_busy;
  (* keep *) wire         probe_desc_fetch_err;
  (* keep *) wire [511:0] probe_desc;
  (* keep *) wire [  2:0] probe_desc_queue;
  (* keep *) wire         probe_desc_slot;
  (* keep *) wire         probe_check_start;
  (* keep *) wire         probe_check_busy;
  (* keep *) wire         probe_check_done;
  (* keep *) wire         probe_commit;
  (* keep *) wire         probe_select_valid;
  (* keep *) wire [  2:0] probe_select_queue;
  (* keep *) wire [ 11:0] probe_aw_addr;
  (* keep *) wire [127:0] probe_cq_tail;

  genvar probe;

  generate
    for (probe = 0; probe < 8; probe = probe + 1) begin : g_probe_queue
      (* keep *) wire [3:0] count;
      (* keep *) wire       alloc;
      (* keep *) wire       retire;

      assign probe_count[probe*4+:4] = count;
      assign probe_alloc[probe] = alloc;
      assign probe_retire[probe] = retire;
    end
    for (probe = 0; probe < 16; probe = probe + 1) begin : g_probe_slot
      (* keep *) wire fetched;

      assign probe_fetched[probe] = fetched;
    end
    for (probe = 0; probe < 4; probe = probe + 1) begin : g_probe_entry
      (* keep *) wire [20:0] entry;

      assign probe_fifo_mem[probe*21+:21] = entry;
    end
  endgenerate

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      if (cpl_valid) begin
        assert(cpl_queue < QUEUES);
        assert(order_count_q[cpl_queue[0]] != 2'd0 &&
               {cpl_job, cpl_rec[15:8], cpl_rec[31:16]} == order_head);
      end
    end
  end

  // REACH
  always @(*) begin
    if (rst_n) begin
      cover(cpl_fire && cpl_queue == 3'd0 && record_open_q[1]);
      cover(cpl_fire && order_count_q[cpl_queue[0]] == 2'd2);
      cover(done_valid && cpl_valid);
      cover(enc_done_fire);
    end
  end

  // HELPERS
  // The fetch FIFO holds the queue and slot of each request in order, the descriptor stage works on one
  // of them, and every stage ties back to the job table and to the order model.
  wire [2:0] job_queue = job_id[5:3];
  wire       job_slot = job_id[0];
  wire [3:0] job_index = {job_queue, job_slot};
  wire [1:0] fifo_count_low = probe_fifo_count[1:0];

  always @(*) begin
    if (rst_n) begin
      assert(probe_aw_addr[11:8] == 4'h0 || (probe_aw_addr[11:8] == 4'h1 && probe_aw_addr[7] == 1'b0));
      assert(probe_fifo_count <= 3'd4);
      assert(probe_fifo_write == probe_fifo_read + fifo_count_low);
      assert(!probe_fifo_ready || probe_fifo_count != 3'd4);
      assert({2'd0, probe_check_start} + {2'd0, probe_check_busy} + {2'd0, probe_check_done} +
             {2'd0, probe_commit} == {2'd0, probe_desc_busy});
      assert(!(probe_select_valid && cpl_valid));
      if (probe_desc_busy) begin
        assert(probe_commit == probe_desc_fetch_err);
      end
      if (probe_desc_busy && probe_desc_fetch_err) begin
        assert(probe_desc[271:264] == 8'd0 && probe_desc[511:496] == 16'd0);
      end
      if (job_valid) begin
        assert(job_queue < QUEUES && job_id[2:1] == 2'd0);
        assert(probe_fetched[job_index]);
        assert(probe_fetched[{job_queue, !probe_retire[job_queue]}] ?
               job_slot == !probe_retire[job_queue] : job_slot == probe_retire[job_queue]);
        assert(job_desc[271:264] == probe_tag[job_index*8+:8] &&
               job_desc[511:496] == probe_cookie[job_index*16+:16] &&
               job_err == probe_err[job_index*8+:8]);
        assert(!running_q[{job_queue[0], job_slot}]);
        assert(probe_done[job_index] == (job_err != 8'd0));
      end
      if (probe_select_valid) begin
        assert(probe_select_queue < QUEUES);
      end
    end
  end

  genvar q;
  genvar k;

  generate
    for (q = 0; q < 8; q = q + 1) begin : g_helper_queue
      localparam [2:0] QUEUE = q;
      wire [3:0] count = probe_count[q*4+:4];
      wire       retire = probe_retire[q];
      wire [3:0] index_r = {QUEUE, retire};
      wire [3:0] index_n = {QUEUE, !retire};
      wire       fetched_r = probe_fetched[index_r];
      wire       fetched_n = probe_fetched[index_n];
      wire [1:0] fetched = {1'b0, fetched_r} + {1'b0, fetched_n};
      wire       first_open = fetched_r ? !retire : retire;
      wire       in_desc = probe_desc_busy && probe_desc_queue == QUEUE;
      wire [3:0] fifo_entries;
      wire [3:0] fifo_earlier;  // an entry of this queue sits ahead of entry k
      wire       record_open = (q < QUEUES) ? record_open_q[q] : 1'b0;
      wire       select_here = probe_select_valid && probe_select_queue == QUEUE;
      wire       offer_here = cpl_valid && cpl_queue == QUEUE;

      for (k = 0; k < 4; k = k + 1) begin : g_entry
        wire [ 1:0] position = probe_fifo_read + k;
        wire [20:0] entry = probe_fifo_mem[position*21+:21];
        wire        here = (k < probe_fifo_count) && !entry[20] && entry[19:17] == QUEUE;

        assign fifo_entries[k] = here;
        if (k == 0) begin : g_first
          assign fifo_earlier[k] = 1'b0;
        end else begin : g_later
          assign fifo_earlier[k] = |fifo_entries[k-1:0];
        end

        always @(*) begin
          if (rst_n && here) begin
            assert(entry[16] == ((fifo_earlier[k] || in_desc) ? !first_open : first_open));
          end
        end
      end

      wire [2:0] waiting = {2'd0, fifo_entries[0]} + {2'd0, fifo_entries[1]} + {2'd0, fifo_entries[2]} +
          {2'd0, fifo_entries[3]} + {2'd0, in_desc};

      always @(*) begin
        if (rst_n) begin
          assert(count <= 4'd2);
          assert(probe_alloc[q] == (retire ^ count[0]));
          assert(probe_occ[index_r] == (count != 4'd0) && probe_occ[index_n] == (count == 4'd2));
          assert(!fetched_r || probe_occ[index_r]);
          assert(!fetched_n || fetched_r);
          assert(!probe_done[index_r] || fetched_r);
          assert(!probe_done[index_n] || fetched_n);
          assert(!fetched_r || probe_done[index_r] || probe_err[index_r*8+:8] == 8'd0);
          assert(!fetched_n || probe_done[index_n] || probe_err[index_n*8+:8] == 8'd0);
          assert(probe_err[index_r*8+:8] != 8'hFF ||
                 (probe_tag[index_r*8+:8] == 8'd0 && probe_cookie[index_r*16+:16] == 16'd0));
          assert(probe_err[index_n*8+:8] != 8'hFF ||
                 (probe_tag[index_n*8+:8] == 8'd0 && probe_cookie[index_n*16+:16] == 16'd0));
          assert({1'b0, waiting} == count - {2'd0, fetched});
          if (in_desc) begin
            assert(probe_desc_slot == first_open);
          end
          assert({1'b0, select_here} + {1'b0, offer_here} + {1'b0, record_open} ==
                 {1'b0, probe_cpl_busy[q]});
          if (select_here || offer_here || record_open) begin
            assert(fetched_r && probe_done[index_r]);
          end
          if (job_valid && job_queue == QUEUE && (select_here || offer_here || record_open)) begin
            assert(job_slot != retire);
          end
          if (offer_here) begin
            assert(cpl_job == {QUEUE, 2'd0, retire} && cpl_rec[15:8] == probe_tag[index_r*8+:8] &&
                   cpl_rec[31:16] == probe_cookie[index_r*16+:16]);
          end
          if (q >= QUEUES) begin
            assert(!probe_enable[q] && count == 4'd0);
          end
        end
      end

      if (q < QUEUES) begin : g_order
        wire       head = record_open ? !retire : retire;
        reg [15:0] record_tail_q;  // CQ_TAIL the record was formed from

        // A record's response advances CQ_TAIL from where it stands, so the tail must not move
        // between the record's choice and its response.
        always @(posedge clk) begin
          if (select_here) begin
            record_tail_q <= probe_cq_tail[q*16+:16];
          end
        end

        always @(*) begin
          if (rst_n && (offer_here || record_open)) begin
            assert(probe_cq_tail[q*16+:16] == record_tail_q);
          end
        end

        wire [3:0] index_h = {QUEUE, head};
        wire [3:0] index_t = {QUEUE, !head};
        wire [1:0] expected = fetched - {1'b0, job_valid && job_queue == QUEUE} - {1'b0, record_open};

        always @(*) begin
          if (rst_n) begin
            assert(order_count_q[q] == expected && fetched >= {1'b0, job_valid && job_queue == QUEUE} +
                   {1'b0, record_open});
            if (order_count_q[q] != 2'd0) begin
              assert(order_entry_q[q][order_read_q[q]] == {QUEUE, 2'd0, head, probe_tag[index_h*8+:8],
                     probe_cookie[index_h*16+:16]});
            end
            if (order_count_q[q] == 2'd2) begin
              assert(order_entry_q[q][!order_read_q[q]] == {QUEUE, 2'd0, !head,
                     probe_tag[index_t*8+:8], probe_cookie[index_t*16+:16]});
            end
            if (running_q[{q[0], 1'b0}]) begin
              assert(probe_fetched[{QUEUE, 1'b0}] && !probe_done[{QUEUE, 1'b0}]);
            end
            if (running_q[{q[0], 1'b1}]) begin
              assert(probe_fetched[{QUEUE, 1'b1}] && !probe_done[{QUEUE, 1'b1}]);
            end
          end
        end
      end
    end
  endgenerate

endmodule
