// DMA unit: the 512-bit AXI4 master shared by every uplink and downlink client.
module mz_dma #(
    parameter NUM_ENGINES = 2
) (
    input  wire          clk,
    input  wire          rst_n,

    // READ CLIENTS (0 descriptor fetch, 1 HARQ prefetch, 2 encoder input)
    input  wire [   2:0] mz_dma_rdreq_valid_i,
    output wire [   2:0] mz_dma_rdreq_ready_o,
    input  wire [ 191:0] mz_dma_rdreq_addr_i,
    input  wire [  47:0] mz_dma_rdreq_beats_i,
    input  wire [   2:0] mz_dma_rdreq_first_i,
    input  wire [  15:0] mz_dma_rdreq_area_i,  // client 1: HARQ area in beats, with rdreq_first
    output wire [   2:0] mz_dma_rd_valid_o,
    input  wire [   2:0] mz_dma_rd_ready_i,
    output wire [ 511:0] mz_dma_rd_data_o,
    output wire          mz_dma_rd_err_o,
    output wire          mz_dma_rd_last_o,

    // WRITE CLIENTS (0 HARQ write-back, 1 output packer, 2 rate matcher, 3 soft output)
    input  wire [   3:0] mz_dma_wrreq_valid_i,
    output wire [   3:0] mz_dma_wrreq_ready_o,
    input  wire [ 255:0] mz_dma_wrreq_addr_i,
    input  wire [  63:0] mz_dma_wrreq_beats_i,
    input  wire [  15:0] mz_dma_wrreq_id_i,
    input  wire [  63:0] mz_dma_wrreq_tag_i,
    input  wire [   3:0] mz_dma_wrreq_last_i,
    output wire [   3:0] mz_dma_wrreq_issued_o,  // pulse: the request's last burst went to AW
    input  wire [   3:0] mz_dma_wr_valid_i,
    output wire [   3:0] mz_dma_wr_ready_o,
    input  wire [2047:0] mz_dma_wr_data_i,
    input  wire [ 255:0] mz_dma_wr_strb_i,
    output wire [   3:0] mz_dma_wrrsp_valid_o,
    output wire [  15:0] mz_dma_wrrsp_tag_o,
    output wire          mz_dma_wrrsp_err_o,
    input  wire          mz_dma_wr_urgent_i,  // client 3 goes first

    // HAZARD ENTRIES (HARQ combiner)
    input  wire          mz_dma_hz_valid_i,
    output wire          mz_dma_hz_ready_o,
    input  wire [  63:0] mz_dma_hz_addr_i,
    input  wire [  15:0] mz_dma_hz_bytes_i,
    input  wire [  15:0] mz_dma_hz_tag_i,

    // STATUS
    output wire          mz_dma_rd_resp_err_o,
    output wire          mz_dma_wr_resp_err_o,
    output wire          mz_dma_idle_o,

    // AXI4 MASTER
    output wire          m_axi_awvalid,
    input  wire          m_axi_awready,
    output wire [   3:0] m_axi_awid,
    output wire [  63:0] m_axi_awaddr,
    output wire [   7:0] m_axi_awlen,
    output wire [   2:0] m_axi_awsize,
    output wire [   1:0] m_axi_awburst,
    output wire [   3:0] m_axi_awcache,
    output wire [   2:0] m_axi_awprot,
    output wire          m_axi_wvalid,
    input  wire          m_axi_wready,
    output wire [ 511:0] m_axi_wdata,
    output wire [  63:0] m_axi_wstrb,
    output wire          m_axi_wlast,
    input  wire          m_axi_bvalid,
    output wire          m_axi_bready,
    input  wire [   3:0] m_axi_bid,
    input  wire [   1:0] m_axi_bresp,
    output wire          m_axi_arvalid,
    input  wire          m_axi_arready,
    output wire [   3:0] m_axi_arid,
    output wire [  63:0] m_axi_araddr,
    output wire [   7:0] m_axi_arlen,
    output wire [   2:0] m_axi_arsize,
    output wire [   1:0] m_axi_arburst,
    output wire [   3:0] m_axi_arcache,
    output wire [   2:0] m_axi_arprot,
    input  wire          m_axi_rvalid,
    output wire          m_axi_rready,
    input  wire [   3:0] m_axi_rid,
    input  wire [ 511:0] m_axi_rdata,
    input  wire [   1:0] m_axi_rresp,
    input  wire          m_axi_rlast
);

  localparam HZ_N = NUM_ENGINES + 2;  // HARQ blocks in flight: one per engine, walk and write-back
  localparam BEAT_W = 58;
  localparam [2:0] SIZE_64 = 3'd6;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

  // HAZARD TRACKER
  wire [       HZ_N-1:0] hz_open;
  wire [HZ_N*BEAT_W-1:0] hz_base;
  wire [HZ_N*BEAT_W-1:0] hz_end;
  wire [       HZ_N-1:0] hz_close;
  wire                   close_valid;
  wire [           15:0] close_tag;
  wire                   hz_idle;
  wire                   rd_idle;
  wire                   wr_idle;

  mz_dma_hz #(
      .ENTRIES(HZ_N),
      .BEAT_W (BEAT_W)
  ) u_hz (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_hz_valid_i      (mz_dma_hz_valid_i),
      .mz_dma_hz_ready_o      (mz_dma_hz_ready_o),
      .mz_dma_hz_addr_i       (mz_dma_hz_addr_i),
      .mz_dma_hz_bytes_i      (mz_dma_hz_bytes_i),
      .mz_dma_hz_tag_i        (mz_dma_hz_tag_i),
      .mz_dma_hz_close_valid_i(close_valid),
      .mz_dma_hz_close_tag_i  (close_tag),
      .mz_dma_hz_open_o       (hz_open),
      .mz_dma_hz_base_o       (hz_base),
      .mz_dma_hz_end_o        (hz_end),
      .mz_dma_hz_close_o      (hz_close),
      .mz_dma_hz_idle_o       (hz_idle)
  );

  // READ ENGINE
  mz_dma_rd #(
      .HZ_N  (HZ_N),
      .BEAT_W(BEAT_W)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mz_dma_rdreq_valid_i(mz_dma_rdreq_valid_i),
      .mz_dma_rdreq_ready_o(mz_dma_rdreq_ready_o),
      .mz_dma_rdreq_addr_i (mz_dma_rdreq_addr_i),
      .mz_dma_rdreq_beats_i(mz_dma_rdreq_beats_i),
      .mz_dma_rdreq_first_i(mz_dma_rdreq_first_i),
      .mz_dma_rdreq_area_i (mz_dma_rdreq_area_i),
      .mz_dma_rd_valid_o   (mz_dma_rd_valid_o),
      .mz_dma_rd_ready_i   (mz_dma_rd_ready_i),
      .mz_dma_rd_data_o    (mz_dma_rd_data_o),
      .mz_dma_rd_err_o     (mz_dma_rd_err_o),
      .mz_dma_rd_last_o    (mz_dma_rd_last_o),
      .mz_dma_hz_open_i    (hz_open),
      .mz_dma_hz_base_i    (hz_base),
      .mz_dma_hz_end_i     (hz_end),
      .mz_dma_hz_close_i   (hz_close),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .mz_dma_rd_resp_err_o(mz_dma_rd_resp_err_o),
      .mz_dma_rd_idle_o    (rd_idle)
  );

  // WRITE ENGINE
  mz_dma_wr u_wr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_wrreq_valid_i   (mz_dma_wrreq_valid_i),
      .mz_dma_wrreq_ready_o   (mz_dma_wrreq_ready_o),
      .mz_dma_wrreq_addr_i    (mz_dma_wrreq_addr_i),
      .mz_dma_wrreq_beats_i   (mz_dma_wrreq_beats_i),
      .mz_dma_wrreq_id_i      (mz_dma_wrreq_id_i),
      .mz_dma_wrreq_tag_i     (mz_dma_wrreq_tag_i),
      .mz_dma_wrreq_last_i    (mz_dma_wrreq_last_i),
      .mz_dma_wrreq_issued_o  (mz_dma_wrreq_issued_o),
      .mz_dma_wr_valid_i      (mz_dma_wr_valid_i),
      .mz_dma_wr_ready_o      (mz_dma_wr_ready_o),
      .mz_dma_wr_data_i       (mz_dma_wr_data_i),
      .mz_dma_wr_strb_i       (mz_dma_wr_strb_i),
      .mz_dma_wrrsp_valid_o   (mz_dma_wrrsp_valid_o),
      .mz_dma_wrrsp_tag_o     (mz_dma_wrrsp_tag_o),
      .mz_dma_wrrsp_err_o     (mz_dma_wrrsp_err_o),
      .mz_dma_wr_urgent_i     (mz_dma_wr_urgent_i),
      .mz_dma_hz_close_valid_o(close_valid),
      .mz_dma_hz_close_tag_o  (close_tag),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .mz_dma_wr_resp_err_o   (mz_dma_wr_resp_err_o),
      .mz_dma_wr_idle_o       (wr_idle)
  );

  // FIXED BURST ATTRIBUTES
  assign m_axi_awsize  = SIZE_64;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_arsize  = SIZE_64;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'd0;

  assign mz_dma_idle_o = rd_idle && wr_idle && hz_idle;

endmodule
