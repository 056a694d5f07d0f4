// Formal harness of mz_dma_rd: the read outstanding limit and the routing of read data by ID.
module mz_dma_rd_formal (
    input wire         clk,
    input wire         rst_n,
    input wire [  2:0] rdreq_valid,
    input wire [191:0] rdreq_addr,
    input wire [ 47:0] rdreq_beats,
    input wire [  2:0] rdreq_first,
    input wire [ 15:0] rdreq_area,
    input wire [  2:0] rd_ready,
    input wire         arready,
    input wire         rvalid,
    input wire [  3:0] rid,
    input wire [  1:0] rresp,
    input wire         rlast
);

  localparam CLIENTS = 3;
  localparam HZ_N = 2;
  localparam BEAT_W = 58;
  localparam MAX_READS = 32;  // at most 32 read bursts outstanding

  wire [CLIENTS-1:0] rdreq_ready;
  wire [CLIENTS-1:0] rd_valid;
  wire [      511:0] rd_data;
  wire               rd_err;
  wire               rd_last;
  wire               arvalid;
  wire [        3:0] arid;
  wire [       63:0] araddr;
  wire [        7:0] arlen;
  wire               rready;
  wire               resp_err;
  wire               idle;

  mz_dma_rd #(
      .HZ_N  (HZ_N),
      .BEAT_W(BEAT_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mz_dma_rdreq_valid_i(rdreq_valid),
      .mz_dma_rdreq_ready_o(rdreq_ready),
      .mz_dma_rdreq_addr_i (rdreq_addr),
      .mz_dma_rdreq_beats_i(rdreq_beats),
      .mz_dma_rdreq_first_i(rdreq_first),
      .mz_dma_rdreq_area_i (rdreq_area),
      .mz_dma_rd_valid_o   (rd_valid),
      .mz_dma_rd_ready_i   (rd_ready),
      .mz_dma_rd_data_o    (rd_data),
      .mz_dma_rd_err_o     (rd_err),
      .mz_dma_rd_last_o    (rd_last),
      .mz_dma_hz_open_i    ({HZ_N{1'b0}}),
      .mz_dma_hz_base_i    ({(HZ_N * BEAT_W) {1'b0}}),
      .mz_dma_hz_end_i     ({(HZ_N * BEAT_W) {1'b0}}),
      .mz_dma_hz_close_i   ({HZ_N{1'b0}}),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (arready),
      .m_axi_arid          (arid),
      .m_axi_araddr        (araddr),
      .m_axi_arlen         (arlen),
      .m_axi_rvalid        (rvalid),
      .m_axi_rready        (rready),
      .m_axi_rid           (rid),
      .m_axi_rdata         ({510'd0, rid[1:0]}),
      .m_axi_rresp         (rresp),
      .m_axi_rlast         (rlast),
      .mz_dma_rd_resp_err_o(resp_err),
      .mz_dma_rd_idle_o    (idle)
  );

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // CLIENTS
  // Requests are beat aligned, never empty, and held until taken.
  reg [CLIENTS-1:0] req_wait_q;
  reg [      191:0] req_addr_q;
  reg [       47:0] req_beats_q;
  reg [CLIENTS-1:0] req_first_q;

  always @(posedge clk) begin
    req_wait_q  <= rdreq_valid & ~rdreq_ready;
    req_addr_q  <= rdreq_addr;
    req_beats_q <= rdreq_beats;
    req_first_q <= rdreq_first;
  end

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      always @(*) begin
        if (rdreq_valid[client]) begin
          assume(rdreq_addr[client*64+:6] == 6'd0);
          assume(rdreq_beats[client*16+:16] != 16'd0);
        end
        if (started && req_wait_q[client]) begin
          assume(rdreq_valid[client]);
          assume(rdreq_addr[client*64+:64] == req_addr_q[client*64+:64]);
          assume(rdreq_beats[client*16+:16] == req_beats_q[client*16+:16]);
          assume(rdreq_first[client] == req_first_q[client]);
        end
      end
    end
  endgenerate

  // SLAVE
  // The slave returns beats only on IDs with a burst outstanding.
  reg [6:0] id_open_q[0:CLIENTS-1];
  reg [6:0] reads_open_q;
  integer   index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < CLIENTS; index = index + 1) begin
        id_open_q[index] <= 7'd0;
      end
      reads_open_q <= 7'd0;
    end else begin
      for (index = 0; index < CLIENTS; index = index + 1) begin
        id_open_q[index] <= id_open_q[index] + (ar_fire && arid == index) -
            (r_fire && rlast && rid == index);
      end
      reads_open_q <= reads_open_q + ar_fire - (r_fire && rlast);
    end
  end

  always @(*) begin
    if (rvalid) begin
      assume(rid < CLIENTS);
      assume(id_open_q[rid[1:0]] != 7'd0);
    end
  end

  // REQUESTS OF EACH CLIENT
  // A request stays open until its client takes the beat flagged last.
  reg [17:0] req_open_q[0:CLIENTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < CLIENTS; index = index + 1) begin
        req_open_q[index] <= 18'd0;
      end
    end else begin
      for (index = 0; index < CLIENTS; index = index + 1) begin
        req_open_q[index] <= req_open_q[index] + (rdreq_valid[index] && rdreq_ready[index]) -
            (rd_valid[index] && rd_ready[index] && rd_last);
      end
    end
  end

  // INTERNALS
  // Connected by the proof script to the read engine's own counter and AR slice, for the helper
  // invariants that make the limit inductive.
  (* keep *) wire [5:0] probe_outstanding;
  (* keep *) wire       probe_ar_main;
  (* keep *) wire       probe_ar_spare;
  (* keep *) wire [3:0] probe_ar_spare_id;

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      assert(reads_open_q <= MAX_READS);
      assert(!arvalid || arid < CLIENTS);
      assert(rd_valid == 3'd0 || rd_valid == 3'd1 || rd_valid == 3'd2 || rd_valid == 3'd4);

      // helpers
      assert(reads_open_q == id_open_q[0] + id_open_q[1] + id_open_q[2]);
      assert(probe_outstanding == reads_open_q + probe_ar_main + probe_ar_spare);
      assert(probe_outstanding <= MAX_READS);
      assert(id_open_q[0] <= MAX_READS && id_open_q[1] <= MAX_READS && id_open_q[2] <= MAX_READS);
      assert(!probe_ar_spare || probe_ar_main);
      assert(arvalid == probe_ar_main);
      assert(!probe_ar_spare || probe_ar_spare_id < CLIENTS);
    end
  end

`ifdef MZ_FORMAL_REQUESTS
  // INTERNALS OF THE REQUEST PATH
  // Connected by the proof script to each splitter's two request stages, each last-flag FIFO, the
  // R FIFO and the AR slice's head, for the helper invariants that make the routing inductive.
  // The script's connect drops a plain alias of a probe, so each is read through an OR with zero.
  (* keep *) wire       probe_pend0;
  (* keep *) wire       probe_act0;
  (* keep *) wire [2:0] probe_last_count0;
  (* keep *) wire [1:0] probe_last_ptr0;
  (* keep *) wire       probe_last0_word0;
  (* keep *) wire       probe_last0_word1;
  (* keep *) wire       probe_last0_word2;
  (* keep *) wire       probe_last0_word3;
  (* keep *) wire       probe_pend1;
  (* keep *) wire       probe_act1;
  (* keep *) wire [2:0] probe_last_count1;
  (* keep *) wire [1:0] probe_last_ptr1;
  (* keep *) wire       probe_last1_word0;
  (* keep *) wire       probe_last1_word1;
  (* keep *) wire       probe_last1_word2;
  (* keep *) wire       probe_last1_word3;
  (* keep *) wire       probe_pend2;
  (* keep *) wire       probe_act2;
  (* keep *) wire [2:0] probe_last_count2;
  (* keep *) wire [1:0] probe_last_ptr2;
  (* keep *) wire       probe_last2_word0;
  (* keep *) wire       probe_last2_word1;
  (* keep *) wire       probe_last2_word2;
  (* keep *) wire       probe_last2_word3;
  (* keep *) wire [  1:0] probe_r_count;
  (* keep *) wire         probe_r_wr_ptr;
  (* keep *) wire [ 47:0] probe_pend_beats;
  (* keep *) wire [  5:0] probe_last_wr_ptr;
  (* keep *) wire         probe_r_ptr;
  (* keep *) wire [517:0] probe_r_word0;
  (* keep *) wire [517:0] probe_r_word1;
  (* keep *) wire [  3:0] probe_ar_main_id;

  localparam R_ID = 514;  // R FIFO word: ID, error, last, data
  localparam R_LAST = 512;

  wire [  2:0] pend_valid = {probe_pend2, probe_pend1, probe_pend0} | 3'd0;
  wire [  2:0] act_valid = {probe_act2, probe_act1, probe_act0} | 3'd0;
  wire [  8:0] last_count = {probe_last_count2, probe_last_count1, probe_last_count0} | 9'd0;
  wire [  5:0] last_ptr = {probe_last_ptr2, probe_last_ptr1, probe_last_ptr0} | 6'd0;
  wire [ 11:0] last_words = {probe_last2_word3, probe_last2_word2, probe_last2_word1,
                             probe_last2_word0, probe_last1_word3, probe_last1_word2,
                             probe_last1_word1, probe_last1_word0, probe_last0_word3,
                             probe_last0_word2, probe_last0_word1, probe_last0_word0} | 12'd0;

  // R FIFO in order: head, then the word behind it
  wire [517:0] r_head = probe_r_ptr ? probe_r_word1 : probe_r_word0;
  wire [517:0] r_next = probe_r_ptr ? probe_r_word0 : probe_r_word1;
  wire         r_head_valid = probe_r_count != 2'd0;
  wire         r_next_valid = probe_r_count == 2'd2;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_route
      // last flags held for this client's bursts, in issue order from the oldest
      wire [2:0] count = last_count[client*3+:3];
      wire [1:0] oldest = last_ptr[client*2+:2];
      wire [3:0] words = last_words[client*4+:4];
      wire [3:0] flags = {words[oldest+2'd3], words[oldest+2'd2], words[oldest+2'd1], words[oldest]};
      wire [3:0] held = (4'd1 << count) - 4'd1;
      wire [3:0] ends = flags & held;
      wire [2:0] ends_count = {2'd0, ends[0]} + {2'd0, ends[1]} + {2'd0, ends[2]} +
          {2'd0, ends[3]};
      wire newest = flags[count[1:0] - 2'd1];
      wire [2:0] in_ar = {2'd0, arvalid && probe_ar_main_id == client} +
          {2'd0, probe_ar_spare && probe_ar_spare_id == client};
      wire [2:0] in_r = {2'd0, r_head_valid && r_head[R_ID+:4] == client && r_head[R_LAST]} +
          {2'd0, r_next_valid && r_next[R_ID+:4] == client && r_next[R_LAST]};

      always @(*) begin
        if (rst_n && rd_valid[client]) begin
          assert(rd_data[1:0] == client);
          assert(req_open_q[client] != 18'd0);
        end

        // helpers
        if (rst_n) begin
          assert(req_open_q[client] == ends_count + pend_valid[client] + act_valid[client]);
          assert({4'd0, count} == in_ar + id_open_q[client] + in_r);
          assert(count <= 3'd4);
          assert(!pend_valid[client] || probe_pend_beats[client*16+:16] != 16'd0);
          assert(probe_last_wr_ptr[client*2+:2] == oldest + count[1:0]);
          assert(count == 3'd0 || newest || act_valid[client]);
          if (r_head_valid && r_head[R_ID+:4] == client && !r_head[R_LAST]) begin
            assert(id_open_q[client] != 7'd0 ||
                   (r_next_valid && r_next[R_ID+:4] == client && r_next[R_LAST]));
          end
          if (r_next_valid && r_next[R_ID+:4] == client && !r_next[R_LAST]) begin
            assert(id_open_q[client] != 7'd0);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      assert(probe_r_count <= 2'd2);
      assert(probe_r_wr_ptr == (probe_r_ptr ^ probe_r_count[0]));
      if (r_head_valid) begin
        assert(r_head[R_ID+:4] < CLIENTS && r_head[1:0] == r_head[R_ID+:2]);
      end
      if (r_next_valid) begin
        assert(r_next[R_ID+:4] < CLIENTS && r_next[1:0] == r_next[R_ID+:2]);
      end
    end
  end
`endif

endmodule
