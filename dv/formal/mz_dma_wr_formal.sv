// Formal harness of mz_dma_wr: the write outstanding limit and the return of responses to clients.
module mz_dma_wr_formal (
    input wire          clk,
    input wire          rst_n,
    input wire [   3:0] wrreq_valid,
    input wire [ 255:0] wrreq_addr,
    input wire [  63:0] wrreq_beats,
    input wire [  15:0] wrreq_id,
    input wire [  63:0] wrreq_tag,
    input wire [   3:0] wrreq_last,
    input wire [   3:0] wr_valid,
    input wire          urgent,
    input wire          awready,
    input wire          wready,
    input wire          bvalid,
    input wire [   3:0] bid,
    input wire [   1:0] bresp
);

  localparam CLIENTS = 4;
  localparam IDS = 16;  // every AXI ID, of which the engine uses 0 to 8
  localparam [3:0] HARQ_ID = 4'd8;
  localparam MAX_WRITES = 16;  // at most 16 write bursts outstanding

  wire [CLIENTS-1:0] wrreq_ready;
  wire [CLIENTS-1:0] wrreq_issued;
  wire [CLIENTS-1:0] wr_ready;
  wire [CLIENTS-1:0] wrrsp_valid;
  wire [       15:0] wrrsp_tag;
  wire               wrrsp_err;
  wire               close_valid;
  wire [       15:0] close_tag;
  wire               awvalid;
  wire [        3:0] awid;
  wire [       63:0] awaddr;
  wire [        7:0] awlen;
  wire               wvalid;
  wire [      511:0] wdata;
  wire [       63:0] wstrb;
  wire               wlast;
  wire               bready;
  wire               resp_err;
  wire               idle;

  mz_dma_wr u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_wrreq_valid_i   (wrreq_valid),
      .mz_dma_wrreq_ready_o   (wrreq_ready),
      .mz_dma_wrreq_addr_i    (wrreq_addr),
      .mz_dma_wrreq_beats_i   (wrreq_beats),
      .mz_dma_wrreq_id_i      (wrreq_id),
      .mz_dma_wrreq_tag_i     (wrreq_tag),
      .mz_dma_wrreq_last_i    (wrreq_last),
      .mz_dma_wrreq_issued_o  (wrreq_issued),
      .mz_dma_wr_valid_i      (wr_valid),
      .mz_dma_wr_ready_o      (wr_ready),
      .mz_dma_wr_data_i       (2048'd0),
      .mz_dma_wr_strb_i       (256'd0),
      .mz_dma_wrrsp_valid_o   (wrrsp_valid),
      .mz_dma_wrrsp_tag_o     (wrrsp_tag),
      .mz_dma_wrrsp_err_o     (wrrsp_err),
      .mz_dma_wr_urgent_i     (urgent),
      .mz_dma_hz_close_valid_o(close_valid),
      .mz_dma_hz_close_tag_o  (close_tag),
      .m_axi_awvalid          (awvalid),
      .m_axi_awready          (awready),
      .m_axi_awid             (awid),
      .m_axi_awaddr           (awaddr),
      .m_axi_awlen            (awlen),
      .m_axi_wvalid           (wvalid),
      .m_axi_wready           (wready),
      .m_axi_wdata            (wdata),
      .m_axi_wstrb            (wstrb),
      .m_axi_wlast            (wlast),
      .m_axi_bvalid           (bvalid),
      .m_axi_bready           (bready),
      .m_axi_bid              (bid),
      .m_axi_bresp            (bresp),
      .mz_dma_wr_resp_err_o   (resp_err),
      .mz_dma_wr_idle_o       (idle)
  );

  wire aw_fire = awvalid && awready;
  wire b_fire = bvalid && bready;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // CLIENTS
  // Requests are beat aligned, never empty and held until taken. HARQ write-back uses ID 8, the
  // others queue IDs 0 to 7.
  reg [CLIENTS-1:0] req_wait_q;
  reg [      255:0] req_addr_q;
  reg [       63:0] req_beats_q;
  reg [       15:0] req_id_q;
  reg [       63:0] req_tag_q;
  reg [CLIENTS-1:0] req_last_q;

  always @(posedge clk) begin
    req_wait_q  <= wrreq_valid & ~wrreq_ready;
    req_addr_q  <= wrreq_addr;
    req_beats_q <= wrreq_beats;
    req_id_q    <= wrreq_id;
    req_tag_q   <= wrreq_tag;
    req_last_q  <= wrreq_last;
  end

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      always @(*) begin
        if (wrreq_valid[client]) begin
          assume(wrreq_addr[client*64+:6] == 6'd0);
          assume(wrreq_beats[client*16+:16] != 16'd0);
          if (client == 0) begin
            assume(wrreq_id[client*4+:4] == HARQ_ID);
          end else begin
            assume(wrreq_id[client*4+:4] < HARQ_ID);
          end
        end
        if (started && req_wait_q[client]) begin
          assume(wrreq_valid[client]);
          assume(wrreq_addr[client*64+:64] == req_addr_q[client*64+:64]);
          assume(wrreq_beats[client*16+:16] == req_beats_q[client*16+:16]);
          assume(wrreq_id[client*4+:4] == req_id_q[client*4+:4]);
          assume(wrreq_tag[client*16+:16] == req_tag_q[client*16+:16]);
          assume(wrreq_last[client] == req_last_q[client]);
        end
      end
    end
  endgenerate

`ifdef MZ_FORMAL_RESPONSES
  // Requests of at most 3 beats in the first 4 KB page keep the bounded proof short. Only a start on
  // the last two beats of the page splits such a request, and any start below beat 62 bursts like
  // beat 0, so those three starts are kept. The clients other than HARQ write-back use IDs 0 and 1,
  // which keeps one ID shared by several clients. The urgent level is free.
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_small
      always @(*) begin
        if (wrreq_valid[client]) begin
          assume(wrreq_addr[client*64+12+:52] == 52'd0);
          assume(wrreq_beats[client*16+:16] <= 16'd3);
          assume(wrreq_addr[client*64+6+:6] == 6'd0 || wrreq_addr[client*64+6+:6] >= 6'd62);
          if (client != 0) begin
            assume(wrreq_id[client*4+:4] <= 4'd1);
          end
        end
      end
    end
  endgenerate
`endif

  // SLAVE
  // A response comes only while a burst is outstanding, and in the response proof only on an ID
  // with a burst outstanding.
  reg [5:0] writes_open_q;
  integer   index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= 6'd0;
    end else begin
      writes_open_q <= writes_open_q + aw_fire - b_fire;
    end
  end

  always @(*) begin
    if (bvalid) begin
      assume(writes_open_q != 6'd0);
    end
  end

`ifdef MZ_FORMAL_RESPONSES
  reg [5:0] id_open_q[0:IDS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < IDS; index = index + 1) begin
        id_open_q[index] <= 6'd0;
      end
    end else begin
      for (index = 0; index < IDS; index = index + 1) begin
        id_open_q[index] <= id_open_q[index] + (aw_fire && awid == index) -
            (b_fire && bid == index);
      end
    end
  end

  always @(*) begin
    if (bvalid) begin
      assume(id_open_q[bid] != 6'd0);
    end
  end

  // TRACKED REQUEST
  // One tag, chosen freely, is sent once by one client. Its response must go to that client, after
  // the request and only once.
  (* anyconst *) reg [15:0] track_tag;
  (* anyconst *) reg [ 1:0] track_client;
  reg track_sent_q;
  reg track_answered_q;
  reg [1:0] track_beats_q;
  wire [CLIENTS-1:0] req_fire = wrreq_valid & wrreq_ready;
  reg [17:0] req_open_q[0:CLIENTS-1];

  always @(*) begin
    assume(track_client < CLIENTS);
    for (index = 0; index < CLIENTS; index = index + 1) begin
      if (wrreq_valid[index] && wrreq_tag[index*16+:16] == track_tag) begin
        assume(index == track_client && !track_sent_q);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_sent_q     <= 1'b0;
      track_answered_q <= 1'b0;
      track_beats_q    <= 2'd0;
      for (index = 0; index < CLIENTS; index = index + 1) begin
        req_open_q[index] <= 18'd0;
      end
    end else begin
      if (|req_fire && wrreq_tag[track_client*16+:16] == track_tag && req_fire[track_client]) begin
        track_sent_q  <= 1'b1;
        track_beats_q <= wrreq_beats[track_client*16+:2];
      end
      if (|wrrsp_valid && wrrsp_tag == track_tag) begin
        track_answered_q <= 1'b1;
      end
      for (index = 0; index < CLIENTS; index = index + 1) begin
        req_open_q[index] <= req_open_q[index] + req_fire[index] - wrrsp_valid[index];
      end
    end
  end

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_response
      always @(*) begin
        if (rst_n && wrrsp_valid[client]) begin
          assert(req_open_q[client] != 18'd0);
          if (wrrsp_tag == track_tag) begin
            assert(client == track_client && track_sent_q && !track_answered_q);
          end
        end
      end
    end
  endgenerate

  // TRACKED ERROR
  // The lines of the tracked request, chosen freely, are written by no other request, so an AW burst
  // that starts in them is one of its own. Bursts of one ID are answered in AW order, so a shift
  // register of own-burst flags per ID names the burst of every response. Lines count from the
  // first page, in which every request starts.
  (* anyconst *) reg [5:0] track_line;
  (* anyconst *) reg [1:0] track_size;
  reg  [3:0] own_q[0:IDS-1];
  reg        track_err_q;
  wire [7:0] track_end = {2'd0, track_line} + {6'd0, track_size};
  wire [7:0] aw_line = {1'b0, awaddr[12:6]};
  wire       aw_own = track_sent_q && aw_line >= {2'd0, track_line} && aw_line < track_end;

  always @(*) begin
    for (index = 0; index < CLIENTS; index = index + 1) begin
      if (wrreq_valid[index]) begin
        if (wrreq_tag[index*16+:16] == track_tag) begin
          assume(wrreq_addr[index*64+6+:6] == track_line);
          assume(wrreq_beats[index*16+:16] == {14'd0, track_size});
        end else begin
          assume({2'd0, wrreq_addr[index*64+6+:6]} >= track_end ||
                 {2'd0, wrreq_addr[index*64+6+:6]} + wrreq_beats[index*16+:8] <= {2'd0, track_line});
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_err_q <= 1'b0;
      for (index = 0; index < IDS; index = index + 1) begin
        own_q[index] <= 4'd0;
      end
    end else begin
      if (b_fire && own_q[bid][0]) begin
        track_err_q <= track_err_q || bresp[1];
      end
      for (index = 0; index < IDS; index = index + 1) begin
        if (aw_fire && awid == index && b_fire && bid == index) begin
          own_q[index] <= (own_q[index] >> 1) | ({3'd0, aw_own} << (id_open_q[index] - 6'd1));
        end else if (aw_fire && awid == index) begin
          own_q[index] <= own_q[index] | ({3'd0, aw_own} << id_open_q[index]);
        end else if (b_fire && bid == index) begin
          own_q[index] <= own_q[index] >> 1;
        end
      end
    end
  end

  // The response of a three-beat request sets the depth the bound must reach.
  wire track_done = |wrrsp_valid && wrrsp_tag == track_tag && track_sent_q && !track_answered_q;

  always @(*) begin
    if (rst_n) begin
      cover(track_done && track_beats_q == 2'd3);
      if (track_done) begin
        assert(wrrsp_err == track_err_q);
      end
    end
  end
`endif

  // INTERNALS
  // Connected by the proof script to the engine's own counter, AW slice and B queue.
  (* keep *) wire [4:0] probe_outstanding;
  (* keep *) wire       probe_aw_main;
  (* keep *) wire       probe_aw_spare;
  (* keep *) wire [1:0] probe_b_count;

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      assert(writes_open_q <= MAX_WRITES);
      assert(wrrsp_valid == 4'd0 || wrrsp_valid == 4'd1 || wrrsp_valid == 4'd2 ||
             wrrsp_valid == 4'd4 || wrrsp_valid == 4'd8);

      // helpers
      assert(probe_outstanding == writes_open_q + probe_aw_main + probe_aw_spare + probe_b_count);
      assert(probe_outstanding <= MAX_WRITES);
      assert(probe_b_count <= 2'd2);
      assert(!probe_aw_spare || probe_aw_main);
      assert(awvalid == probe_aw_main);
    end
  end


endmodule
