// DMA write engine: staged client data to AW and W bursts, B responses folded per request.
module mz_dma_wr #(
    parameter CLIENTS = 4  // never overridden
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // CLIENT REQUESTS
    input  wire [     CLIENTS-1:0] mz_dma_wrreq_valid_i,
    output wire [     CLIENTS-1:0] mz_dma_wrreq_ready_o,
    input  wire [  CLIENTS*64-1:0] mz_dma_wrreq_addr_i,
    input  wire [  CLIENTS*16-1:0] mz_dma_wrreq_beats_i,
    input  wire [   CLIENTS*4-1:0] mz_dma_wrreq_id_i,
    input  wire [  CLIENTS*16-1:0] mz_dma_wrreq_tag_i,
    input  wire [     CLIENTS-1:0] mz_dma_wrreq_last_i,
    output reg  [     CLIENTS-1:0] mz_dma_wrreq_issued_o,  // pulse: a request's last burst is in AW

    // CLIENT DATA
    input  wire [     CLIENTS-1:0] mz_dma_wr_valid_i,
    output wire [     CLIENTS-1:0] mz_dma_wr_ready_o,
    input  wire [ CLIENTS*512-1:0] mz_dma_wr_data_i,
    input  wire [  CLIENTS*64-1:0] mz_dma_wr_strb_i,

    // CLIENT RESPONSES
    output wire [     CLIENTS-1:0] mz_dma_wrrsp_valid_o,
    output wire [            15:0] mz_dma_wrrsp_tag_o,
    output wire                    mz_dma_wrrsp_err_o,
    input  wire                    mz_dma_wr_urgent_i,  // the last client goes first

    // HAZARD CLOSE
    output wire                    mz_dma_hz_close_valid_o,
    output wire [            15:0] mz_dma_hz_close_tag_o,

    // AXI WRITE
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [             3:0] m_axi_awid,
    output wire [            63:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [           511:0] m_axi_wdata,
    output wire [            63:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [             3:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,

    // STATUS
    output wire                    mz_dma_wr_resp_err_o,  // pulse per B with an error
    output wire                    mz_dma_wr_idle_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
`include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] HZ_CLIENT = 2'd0;  // HARQ write-back
  localparam [1:0] URGENT_CLIENT = 2'd3;  // soft output, the last client
  localparam TAG_W = 16;
  localparam ID_W = MZ_AXI_ID_W;
  localparam SIDE_W = ID_W + TAG_W + 1;
  localparam LEN_W = 7;
  localparam BEAT_DATA_W = MZ_AXI_DATA_W + MZ_AXI_STRB_W;
  localparam STAGE_DEPTH = 2 * MZ_MAX_BURST;
  localparam STAGED_W = 8;  // 0 to 128 beats
  localparam STAGE_DELAY = 3;  // push to the beat being at the staging FIFO output
  localparam OUT_W = 5;  // 0 to 16 bursts
  localparam [OUT_W-1:0] OUT_MAX = MZ_MAX_WR_OUTSTANDING[OUT_W-1:0];
  localparam NUM_IDS = MZ_WID_HARQ + 1;  // queue IDs 0 to 7 and the HARQ ID
  localparam ID_SLOTS = 1 << MZ_AXI_ID_W;  // tables indexed by any ID, unused ones empty
  localparam CLIENT_W = 2;
  localparam [CLIENTS-1:0] CLIENT_ONE = 1;
  localparam BURST_W = CLIENT_W + 1 + 1 + TAG_W;  // client, request last, hazard last, tag
  localparam ORDER_W = CLIENT_W + 6;  // client, last beat index
  localparam AW_W = ID_W + MZ_AXI_ADDR_W + 8;
  localparam W_W = BEAT_DATA_W + 1;

  // SPLITTERS AND STAGING
  wire [      CLIENTS-1:0] burst_valid;
  wire [      CLIENTS-1:0] burst_take;
  wire [   CLIENTS*64-1:0] burst_addr;
  wire [CLIENTS*LEN_W-1:0] burst_beats;
  wire [      CLIENTS-1:0] burst_last;
  wire [CLIENTS*SIDE_W-1:0] burst_side;
  wire [      CLIENTS-1:0] split_idle;
  wire [      CLIENTS-1:0] stage_pop_valid;
  wire [      CLIENTS-1:0] stage_pop_ready;
  wire [CLIENTS*BEAT_DATA_W-1:0] stage_pop_data;
  wire [      CLIENTS-1:0] stage_empty;
  wire [      CLIENTS-1:0] staged_enough;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      wire [$clog2(STAGE_DEPTH+1)-1:0] stage_count;
      reg  [STAGE_DELAY-1:0] push_delay_q;
      reg  [   STAGED_W-1:0] staged_q;  // beats at the FIFO output not yet given to a burst
      wire                   push_fire = mz_dma_wr_valid_i[client] && mz_dma_wr_ready_o[client];
      wire [      LEN_W-1:0] beats = burst_beats[client*LEN_W+:LEN_W];

      mz_dma_split #(
          .SIDE_W(SIDE_W),
          .HZ_EN (0),
          .HZ_N  (1)
      ) u_split (
          .clk                 (clk),
          .rst_n               (rst_n),
          .mz_dma_req_valid_i  (mz_dma_wrreq_valid_i[client]),
          .mz_dma_req_ready_o  (mz_dma_wrreq_ready_o[client]),
          .mz_dma_req_addr_i   (mz_dma_wrreq_addr_i[client*64+:64]),
          .mz_dma_req_beats_i  (mz_dma_wrreq_beats_i[client*16+:16]),
          .mz_dma_req_first_i  (1'b0),
          .mz_dma_req_area_i   (16'd0),
          .mz_dma_req_side_i   ({
            mz_dma_wrreq_id_i[client*ID_W+:ID_W],
            mz_dma_wrreq_tag_i[client*TAG_W+:TAG_W],
            mz_dma_wrreq_last_i[client]
          }),
          .mz_dma_hz_open_i    (1'b0),
          .mz_dma_hz_base_i    (58'd0),
          .mz_dma_hz_end_i     (58'd0),
          .mz_dma_hz_close_i   (1'b0),
          .mz_dma_burst_valid_o(burst_valid[client]),
          .mz_dma_burst_take_i (burst_take[client]),
          .mz_dma_burst_addr_o (burst_addr[client*64+:64]),
          .mz_dma_burst_beats_o(burst_beats[client*LEN_W+:LEN_W]),
          .mz_dma_burst_last_o (burst_last[client]),
          .mz_dma_burst_side_o (burst_side[client*SIDE_W+:SIDE_W]),
          .mz_dma_split_idle_o (split_idle[client])
      );

      mz_fifo #(
          .DEPTH(STAGE_DEPTH),
          .WIDTH(BEAT_DATA_W)
      ) u_stage (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(mz_dma_wr_valid_i[client]),
          .push_ready(mz_dma_wr_ready_o[client]),
          .push_data ({
            mz_dma_wr_strb_i[client*MZ_AXI_STRB_W+:MZ_AXI_STRB_W],
            mz_dma_wr_data_i[client*MZ_AXI_DATA_W+:MZ_AXI_DATA_W]
          }),
          .pop_valid (stage_pop_valid[client]),
          .pop_ready (stage_pop_ready[client]),
          .pop_data  (stage_pop_data[client*BEAT_DATA_W+:BEAT_DATA_W]),
          .count     (stage_count)
      );

      // STAGED BEATS
      // A beat counts only once it can have reached the FIFO output, so a burst whose beats are
      // all counted streams on W without a gap. A burst takes its beats off the count at AW issue.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          push_delay_q <= {STAGE_DELAY{1'b0}};
          staged_q     <= {STAGED_W{1'b0}};
        end else begin
          push_delay_q <= {push_delay_q[STAGE_DELAY-2:0], push_fire};
          staged_q <= staged_q + {{(STAGED_W - 1) {1'b0}}, push_delay_q[STAGE_DELAY-1]} -
              (burst_take[client] ? {1'b0, beats} : {STAGED_W{1'b0}});
        end
      end

      assign staged_enough[client] = (staged_q >= {1'b0, beats});
      assign stage_empty[client] = (stage_count == 0) && (push_delay_q == {STAGE_DELAY{1'b0}});
    end
  endgenerate

  // ARBITRATION
  // Round robin per burst between HARQ write-back, the output packer, the rate matcher and the
  // soft output, except that the soft output wins while it is urgent. An urgent grant leaves the
  // turn where it was.
  reg  [       OUT_W-1:0] outstanding_q;
  reg  [    CLIENT_W-1:0] prefer_q;  // client that wins a tie
  wire                    aw_in_ready;
  wire                    order_push_ready;
  wire [      ID_SLOTS-1:0] id_push_ready;
  wire [      CLIENTS-1:0] id_room;
  wire                    room = (outstanding_q != OUT_MAX) && aw_in_ready && order_push_ready;
  wire [      CLIENTS-1:0] candidate = burst_valid & staged_enough & id_room & {CLIENTS{room}};
  wire                    aw_push = |candidate;

  function [CLIENT_W-1:0] next_client;
    input [CLIENT_W-1:0] client_number;
    begin
      next_client = (client_number == CLIENTS[CLIENT_W-1:0] - 1'b1) ? {CLIENT_W{1'b0}} :
          client_number + 1'b1;
    end
  endfunction

  wire [CLIENT_W-1:0] second_client = next_client(prefer_q);
  wire [CLIENT_W-1:0] third_client = next_client(second_client);
  wire [CLIENT_W-1:0] fourth_client = next_client(third_client);
  wire                urgent_grant = mz_dma_wr_urgent_i && candidate[URGENT_CLIENT];
  wire [CLIENT_W-1:0] grant_client = urgent_grant ? URGENT_CLIENT : candidate[prefer_q] ?
      prefer_q : candidate[second_client] ? second_client : candidate[third_client] ?
      third_client : fourth_client;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_room
      wire [ID_W-1:0] burst_id = burst_side[client*SIDE_W+TAG_W+1+:ID_W];
      assign id_room[client] = id_push_ready[burst_id];
      assign burst_take[client] = aw_push && (grant_client == client);
    end
  endgenerate

  wire [SIDE_W-1:0] grant_side = burst_side[grant_client*SIDE_W+:SIDE_W];
  wire [ID_W-1:0] grant_id = grant_side[TAG_W+1+:ID_W];
  wire [TAG_W-1:0] grant_tag = grant_side[1+:TAG_W];
  wire grant_hz_last = grant_side[0];
  wire [LEN_W-1:0] grant_beats = burst_beats[grant_client*LEN_W+:LEN_W];
  wire grant_last = burst_last[grant_client];
  wire [63:0] grant_addr = burst_addr[grant_client*64+:64];
  wire [7:0] grant_len = {1'b0, grant_beats} - 8'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_q              <= {CLIENT_W{1'b0}};
      mz_dma_wrreq_issued_o <= {CLIENTS{1'b0}};
    end else begin
      mz_dma_wrreq_issued_o <= burst_take & burst_last;
      if (aw_push && !urgent_grant) begin
        prefer_q <= next_client(grant_client);
      end
    end
  end

  // AW STAGE
  wire [AW_W-1:0] aw_data;

  mz_dma_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_skid_in_valid_i (aw_push),
      .mz_dma_skid_in_ready_o (aw_in_ready),
      .mz_dma_skid_in_data_i  ({grant_id, grant_addr, grant_len}),
      .mz_dma_skid_out_valid_o(m_axi_awvalid),
      .mz_dma_skid_out_ready_i(m_axi_awready),
      .mz_dma_skid_out_data_o (aw_data)
  );

  assign m_axi_awid   = aw_data[AW_W-1-:ID_W];
  assign m_axi_awaddr = aw_data[8+:MZ_AXI_ADDR_W];
  assign m_axi_awlen  = aw_data[7:0];

  // W ORDER
  wire               order_valid;
  wire               order_pop;
  wire [ORDER_W-1:0] order_data;
  wire [        4:0] unused_order_count;

  mz_fifo #(
      .DEPTH(MZ_MAX_WR_OUTSTANDING),
      .WIDTH(ORDER_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_push),
      .push_ready(order_push_ready),
      .push_data ({grant_client, grant_len[5:0]}),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_data),
      .count     (unused_order_count)
  );

  // W ENGINE
  reg  [5:0] w_beat_q;
  wire       w_in_ready;
  wire [CLIENT_W-1:0] w_client = order_data[ORDER_W-1-:CLIENT_W];
  wire       w_final = (w_beat_q == order_data[5:0]);
  wire       w_go = order_valid && w_in_ready && stage_pop_valid[w_client];
  wire [BEAT_DATA_W-1:0] w_beat = stage_pop_data[w_client*BEAT_DATA_W+:BEAT_DATA_W];
  wire [W_W-1:0] w_data;

  assign order_pop = w_go && w_final;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_pop
      assign stage_pop_ready[client] = w_go && (w_client == client);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 6'd0;
    end else if (w_go) begin
      w_beat_q <= w_final ? 6'd0 : w_beat_q + 6'd1;
    end
  end

  mz_dma_skid #(
      .WIDTH(W_W)
  ) u_w (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_skid_in_valid_i (w_go),
      .mz_dma_skid_in_ready_o (w_in_ready),
      .mz_dma_skid_in_data_i  ({w_final, w_beat}),
      .mz_dma_skid_out_valid_o(m_axi_wvalid),
      .mz_dma_skid_out_ready_i(m_axi_wready),
      .mz_dma_skid_out_data_o (w_data)
  );

  assign m_axi_wlast = w_data[W_W-1];
  assign m_axi_wstrb = w_data[MZ_AXI_DATA_W+:MZ_AXI_STRB_W];
  assign m_axi_wdata = w_data[MZ_AXI_DATA_W-1:0];

  // BURSTS IN FLIGHT PER ID
  // Responses of one ID return in issue order, and the bursts of one request share its ID, so
  // the response of a request's last burst is its last. Requests of different clients interleave
  // on one ID, so the error seen on the bursts before a request's last is kept per ID and client.
  wire               b_valid;
  wire [ID_W:0]      b_data;
  wire [ID_W-1:0]    b_id = b_data[ID_W:1];
  wire               b_err = b_data[0];
  wire               b_known = (b_id < NUM_IDS);
  wire [ID_SLOTS-1:0] id_pop_valid;
  wire [ID_SLOTS*BURST_W-1:0] id_pop_data;
  reg  [ID_SLOTS*CLIENTS-1:0] err_seen_q;
  wire [        1:0] unused_b_count;

  mz_fifo #(
      .DEPTH(2),
      .WIDTH(ID_W + 1)
  ) u_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_bvalid),
      .push_ready(m_axi_bready),
      .push_data ({m_axi_bid, m_axi_bresp[1]}),
      .pop_valid (b_valid),
      .pop_ready (1'b1),
      .pop_data  (b_data),
      .count     (unused_b_count)
  );

  genvar id;
  generate
    for (id = 0; id < ID_SLOTS; id = id + 1) begin : g_id
      if (id < NUM_IDS) begin : g_used
        wire [4:0] unused_burst_count;

        mz_fifo #(
            .DEPTH(MZ_MAX_WR_OUTSTANDING),
            .WIDTH(BURST_W)
        ) u_burst (
            .clk       (clk),
            .rst_n     (rst_n),
            .push_valid(aw_push && (grant_id == id)),
            .push_ready(id_push_ready[id]),
            .push_data ({grant_client, grant_last, grant_hz_last && grant_last, grant_tag}),
            .pop_valid (id_pop_valid[id]),
            .pop_ready (b_valid && (b_id == id)),
            .pop_data  (id_pop_data[id*BURST_W+:BURST_W]),
            .count     (unused_burst_count)
        );
      end else begin : g_unused
        assign id_push_ready[id] = 1'b0;
        assign id_pop_valid[id] = 1'b0;
        assign id_pop_data[id*BURST_W+:BURST_W] = {BURST_W{1'b0}};
      end
    end
  endgenerate

  wire [BURST_W-1:0] b_burst = id_pop_data[b_id*BURST_W+:BURST_W];
  wire [CLIENT_W-1:0] b_client = b_burst[BURST_W-1-:CLIENT_W];
  wire               b_req_last = b_burst[TAG_W+1];
  wire               b_hz_last = b_burst[TAG_W];
  wire [TAG_W-1:0]   b_tag = b_burst[TAG_W-1:0];
  wire [ID_W+CLIENT_W-1:0] b_slot = {b_id, b_client};
  wire               b_seen = b_known && err_seen_q[b_slot];
  wire               b_done = b_valid && b_known && id_pop_valid[b_id] && b_req_last;

  // RESPONSES
  reg [CLIENTS-1:0] rsp_valid_q;
  reg [  TAG_W-1:0] rsp_tag_q;
  reg               rsp_err_q;
  reg               close_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_seen_q    <= {(ID_SLOTS * CLIENTS) {1'b0}};
      rsp_valid_q   <= {CLIENTS{1'b0}};
      rsp_tag_q     <= {TAG_W{1'b0}};
      rsp_err_q     <= 1'b0;
      close_valid_q <= 1'b0;
    end else begin
      if (b_valid && b_known) begin
        err_seen_q[b_slot] <= b_req_last ? 1'b0 : (b_seen || b_err);
      end
      rsp_valid_q   <= {CLIENTS{b_done}} & (CLIENT_ONE << b_client);
      close_valid_q <= b_done && b_hz_last && (b_client == HZ_CLIENT);
      if (b_done) begin
        rsp_tag_q <= b_tag;
        rsp_err_q <= b_seen || b_err;
      end
    end
  end

  assign mz_dma_wrrsp_valid_o = rsp_valid_q;
  assign mz_dma_wrrsp_tag_o = rsp_tag_q;
  assign mz_dma_wrrsp_err_o = rsp_err_q;
  assign mz_dma_hz_close_valid_o = close_valid_q;
  assign mz_dma_hz_close_tag_o = rsp_tag_q;

  // OUTSTANDING BURSTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {OUT_W{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {{(OUT_W - 1) {1'b0}}, aw_push} -
          {{(OUT_W - 1) {1'b0}}, b_valid};
    end
  end

  assign mz_dma_wr_resp_err_o = b_valid && b_err;
  assign mz_dma_wr_idle_o = (&split_idle) && (&stage_empty) && !order_valid &&
      (outstanding_q == {OUT_W{1'b0}}) && !m_axi_wvalid && !m_axi_awvalid && !b_valid &&
      !(|rsp_valid_q);

  wire unused = m_axi_bresp[0];  // EXOKAY is not an error

endmodule
