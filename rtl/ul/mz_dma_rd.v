// DMA read engine: client requests to AR bursts, R beats routed back by ID.
module mz_dma_rd #(
    parameter HZ_N = 4,
    parameter BEAT_W = 58,  // never overridden
    parameter CLIENTS = 3  // never overridden
) (
    input  wire                      clk,
    input  wire                      rst_n,

    // CLIENT REQUESTS
    input  wire [       CLIENTS-1:0] mz_dma_rdreq_valid_i,
    output wire [       CLIENTS-1:0] mz_dma_rdreq_ready_o,
    input  wire [    CLIENTS*64-1:0] mz_dma_rdreq_addr_i,
    input  wire [    CLIENTS*16-1:0] mz_dma_rdreq_beats_i,
    input  wire [       CLIENTS-1:0] mz_dma_rdreq_first_i,
    input  wire [              15:0] mz_dma_rdreq_area_i,  // HARQ prefetch only

    // CLIENT DATA
    output wire [       CLIENTS-1:0] mz_dma_rd_valid_o,
    input  wire [       CLIENTS-1:0] mz_dma_rd_ready_i,
    output wire [             511:0] mz_dma_rd_data_o,
    output wire                      mz_dma_rd_err_o,
    output wire                      mz_dma_rd_last_o,

    // HAZARD ENTRIES
    input  wire [          HZ_N-1:0] mz_dma_hz_open_i,
    input  wire [   HZ_N*BEAT_W-1:0] mz_dma_hz_base_i,
    input  wire [   HZ_N*BEAT_W-1:0] mz_dma_hz_end_i,
    input  wire [          HZ_N-1:0] mz_dma_hz_close_i,

    // AXI READ
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    output wire [               3:0] m_axi_arid,
    output wire [              63:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire [               3:0] m_axi_rid,
    input  wire [             511:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,

    // STATUS
    output wire                      mz_dma_rd_resp_err_o,  // pulse per R beat with an error
    output wire                      mz_dma_rd_idle_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
`include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HZ_CLIENT = 1;  // HARQ prefetch
  localparam LEN_W = 7;
  localparam OUT_W = 6;  // 0 to 32 bursts
  localparam [OUT_W-1:0] OUT_MAX = MZ_MAX_RD_OUTSTANDING[OUT_W-1:0];
  localparam AR_W = MZ_AXI_ID_W + MZ_AXI_ADDR_W + 8;
  localparam R_W = MZ_AXI_ID_W + 2 + MZ_AXI_DATA_W;
  localparam LAST_DEPTH = MZ_MAX_RD_OUTSTANDING;

  // SPLITTERS
  wire [     CLIENTS-1:0] burst_valid;
  wire [     CLIENTS-1:0] burst_take;
  wire [  CLIENTS*64-1:0] burst_addr;
  wire [CLIENTS*LEN_W-1:0] burst_beats;
  wire [     CLIENTS-1:0] burst_last;
  wire [     CLIENTS-1:0] split_idle;
  wire [     CLIENTS-1:0] last_push_ready;
  wire [     CLIENTS-1:0] last_pop_valid;
  wire [     CLIENTS-1:0] last_pop_ready;
  wire [     CLIENTS-1:0] last_pop_data;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      wire       unused_side;
      wire [5:0] unused_last_count;

      mz_dma_split #(
          .SIDE_W(1),
          .HZ_EN (client == HZ_CLIENT),
          .HZ_N  (HZ_N),
          .BEAT_W(BEAT_W)
      ) u_split (
          .clk                 (clk),
          .rst_n               (rst_n),
          .mz_dma_req_valid_i  (mz_dma_rdreq_valid_i[client]),
          .mz_dma_req_ready_o  (mz_dma_rdreq_ready_o[client]),
          .mz_dma_req_addr_i   (mz_dma_rdreq_addr_i[client*64+:64]),
          .mz_dma_req_beats_i  (mz_dma_rdreq_beats_i[client*16+:16]),
          .mz_dma_req_first_i  (mz_dma_rdreq_first_i[client]),
          .mz_dma_req_area_i   ((client == HZ_CLIENT) ? mz_dma_rdreq_area_i : 16'd0),
          .mz_dma_req_side_i   (1'b0),
          .mz_dma_hz_open_i    (mz_dma_hz_open_i),
          .mz_dma_hz_base_i    (mz_dma_hz_base_i),
          .mz_dma_hz_end_i     (mz_dma_hz_end_i),
          .mz_dma_hz_close_i   (mz_dma_hz_close_i),
          .mz_dma_burst_valid_o(burst_valid[client]),
          .mz_dma_burst_take_i (burst_take[client]),
          .mz_dma_burst_addr_o (burst_addr[client*64+:64]),
          .mz_dma_burst_beats_o(burst_beats[client*LEN_W+:LEN_W]),
          .mz_dma_burst_last_o (burst_last[client]),
          .mz_dma_burst_side_o (unused_side),
          .mz_dma_split_idle_o (split_idle[client])
      );

      // Last-of-request flag of every burst in flight, in issue order, which is also the order
      // the bursts of one ID return in.
      mz_fifo #(
          .DEPTH(LAST_DEPTH),
          .WIDTH(1)
      ) u_last (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(burst_take[client]),
          .push_ready(last_push_ready[client]),
          .push_data (burst_last[client]),
          .pop_valid (last_pop_valid[client]),
          .pop_ready (last_pop_ready[client]),
          .pop_data  (last_pop_data[client]),
          .count     (unused_last_count)
      );
    end
  endgenerate

  // ARBITRATION
  // Fixed priority by client number: descriptor fetch, then HARQ prefetch, then encoder input.
  reg  [       OUT_W-1:0] outstanding_q;
  wire                    ar_in_ready;
  wire                    room = (outstanding_q != OUT_MAX) && ar_in_ready;
  wire [     CLIENTS-1:0] candidate = burst_valid & last_push_ready & {CLIENTS{room}};
  reg  [     CLIENTS-1:0] grant;
  reg  [            63:0] grant_addr;
  reg  [       LEN_W-1:0] grant_beats;
  reg  [MZ_AXI_ID_W-1:0] grant_id;
  integer index;

  always @(*) begin
    grant       = {CLIENTS{1'b0}};
    grant_addr  = 64'd0;
    grant_beats = {LEN_W{1'b0}};
    grant_id    = {MZ_AXI_ID_W{1'b0}};
    for (index = CLIENTS - 1; index >= 0; index = index - 1) begin
      if (candidate[index]) begin
        grant        = {CLIENTS{1'b0}};
        grant[index] = 1'b1;
        grant_addr   = burst_addr[index*64+:64];
        grant_beats  = burst_beats[index*LEN_W+:LEN_W];
        grant_id     = index[MZ_AXI_ID_W-1:0];
      end
    end
  end

  assign burst_take = grant;
  wire ar_push = |grant;

  // AR STAGE
  wire [AR_W-1:0] ar_data;
  wire [     7:0] grant_len = {1'b0, grant_beats} - 8'd1;

  mz_dma_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_skid_in_valid_i (ar_push),
      .mz_dma_skid_in_ready_o (ar_in_ready),
      .mz_dma_skid_in_data_i  ({grant_id, grant_addr, grant_len}),
      .mz_dma_skid_out_valid_o(m_axi_arvalid),
      .mz_dma_skid_out_ready_i(m_axi_arready),
      .mz_dma_skid_out_data_o (ar_data)
  );

  assign m_axi_arid   = ar_data[AR_W-1-:MZ_AXI_ID_W];
  assign m_axi_araddr = ar_data[8+:MZ_AXI_ADDR_W];
  assign m_axi_arlen  = ar_data[7:0];

  // R STAGE
  wire             r_valid;
  wire [      1:0] unused_r_count;
  wire [  R_W-1:0] r_data;
  wire             r_pop;
  wire             r_accept_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire [MZ_AXI_ID_W-1:0] r_id = r_data[R_W-1-:MZ_AXI_ID_W];
  wire             r_err = r_data[MZ_AXI_DATA_W+1];
  wire             r_last = r_data[MZ_AXI_DATA_W];

  mz_fifo #(
      .DEPTH(2),
      .WIDTH(R_W)
  ) u_r (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid),
      .push_ready(m_axi_rready),
      .push_data ({m_axi_rid, m_axi_rresp[1], m_axi_rlast, m_axi_rdata}),
      .pop_valid (r_valid),
      .pop_ready (r_pop),
      .pop_data  (r_data),
      .count     (unused_r_count)
  );

  // ROUTING
  // Read IDs equal client numbers. A beat with an ID that no client owns is dropped. A client that
  // stalls its data holds the R channel, so clients request only what they can take.
  wire [CLIENTS-1:0] owner;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_route
      assign owner[client] = (r_id == client);
    end
  endgenerate

  assign r_pop = r_valid && (|(owner & mz_dma_rd_ready_i) || !(|owner));
  assign last_pop_ready = owner & {CLIENTS{r_pop && r_last}};

  assign mz_dma_rd_valid_o = owner & {CLIENTS{r_valid}};
  assign mz_dma_rd_data_o = r_data[MZ_AXI_DATA_W-1:0];
  assign mz_dma_rd_err_o = r_err;
  assign mz_dma_rd_last_o = r_last && |(owner & last_pop_data);

  // OUTSTANDING BURSTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {OUT_W{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {{(OUT_W - 1) {1'b0}}, ar_push} -
          {{(OUT_W - 1) {1'b0}}, r_accept_last};
    end
  end

  assign mz_dma_rd_resp_err_o = r_pop && r_err && |owner;
  assign mz_dma_rd_idle_o = (&split_idle) && (outstanding_q == {OUT_W{1'b0}}) && !r_valid &&
      !m_axi_arvalid;

  wire unused = |{last_pop_valid, m_axi_rresp[0]};  // EXOKAY is not an error

endmodule
