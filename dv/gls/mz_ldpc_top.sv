module mz_ldpc_top #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter LLR_W = 8,
    parameter HARQ_W = 8,
    parameter JOBS_PER_QUEUE = 4
) (
    input wire clk,
    input wire rst_n,

    // LLR INGRESS
    input  wire         s_axis_llr_tvalid,
    output wire         s_axis_llr_tready,
    input  wire [511:0] s_axis_llr_tdata,
    input  wire [  7:0] s_axis_llr_tuser,
    input  wire         s_axis_llr_tlast,

    // AXI4 MASTER
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    // AXI4-LITE SLAVE
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // INTERRUPTS
    output wire [7:0] irq
);

  `include "mz_defs.vh"

  // NETLIST
  // The parameters take the values that the netlist was synthesized with, which make also gives
  // the bench.
  mz_ldpc_top_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq)
  );

  // PROBES OF THE RTL BENCH
  // The bench reads these unit signals in four tests of its own. The flat netlist does not keep
  // them, so they stay unknown here and those tests are refused.
  logic [              7:0] mz_jfe_abort = 'x;
  logic                     mz_dsp_drop_valid = 'x;
  logic [              5:0] mz_dsp_drop_job = 'x;
  logic [  NUM_ENGINES-1:0] mz_dsp_eng_abort = 'x;
  logic [NUM_ENGINES*6-1:0] mz_dsp_eng_job = 'x;
  logic [NUM_ENGINES*8-1:0] mz_dsp_eng_cb = 'x;
  logic                     mz_rrc_cb_done_valid = 'x;
  logic                     mz_rrc_walk_valid = 'x;
  logic [     MZ_CBP_W-1:0] mz_rrc_walk_prm = 'x;
  logic                     mz_hcb_walk_ready = 'x;
  logic [  NUM_ENGINES-1:0] mz_eng_hb_valid = 'x;
  logic [  NUM_ENGINES-1:0] mz_eng_res_valid = 'x;
  logic [  NUM_ENGINES-1:0] mz_eng_res_aborted = 'x;
  logic [  NUM_ENGINES-1:0] mz_eng_busy = 'x;

  if (1) begin : u_dma
    logic [  2:0] mz_dma_rdreq_valid_i = 'x;
    logic [  2:0] mz_dma_rdreq_ready_o = 'x;
    logic [191:0] mz_dma_rdreq_addr_i = 'x;
    logic [ 47:0] mz_dma_rdreq_beats_i = 'x;
    logic [  2:0] mz_dma_rdreq_first_i = 'x;
    logic         mz_dma_hz_valid_i = 'x;
    logic         mz_dma_hz_ready_o = 'x;
    logic [ 63:0] mz_dma_hz_addr_i = 'x;
    logic [ 15:0] mz_dma_hz_bytes_i = 'x;
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    if (1) begin : u_engine
      logic mz_eng_iter_start_o = 1'bx;
    end
  end

  initial begin
    string test;
    void'($value$plusargs("TEST=%s", test));
    if (test inside {"harq_hazard_hold", "harq_hazard_shift", "abort_decode_seen", "abort_walk_seen"})
      $fatal(1, "test %s reads unit signals that the netlist does not have", test);
  end

endmodule
