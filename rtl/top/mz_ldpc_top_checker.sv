// Handshake and protocol assertions on the ports of mz_ldpc_top.
module mz_ldpc_top_checker #(
    parameter int HZ_N = 4  // hazard entries of the DMA
) (
    input logic         clk,
    input logic         rst_n,

    // LLR INGRESS
    input logic         s_axis_llr_tvalid,
    input logic         s_axis_llr_tready,
    input logic [511:0] s_axis_llr_tdata,
    input logic [  7:0] s_axis_llr_tuser,
    input logic         s_axis_llr_tlast,

    // AXI4 MASTER
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,

    // AXI4-LITE SLAVE
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 11:0] s_axil_awaddr,
    input logic [  2:0] s_axil_awprot,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 11:0] s_axil_araddr,
    input logic [  2:0] s_axil_arprot,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic [  7:0] irq,

    // RATE MATCHER OUTPUT AND ITS COMPLETION (inside the block)
    input logic         mz_rmt_wrreq_valid,
    input logic [  3:0] mz_dma_wrreq_ready,
    input logic [ 15:0] mz_rmt_wrreq_tag,
    input logic [  3:0] mz_dma_wrreq_issued,
    input logic         mz_rmt_done_valid,
    input logic         mz_jfe_enc_done_ready,
    input logic [  5:0] mz_rmt_done_job,

    // HARQ PREFETCH AND WRITE-BACK (inside the block)
    input logic         mz_rrc_pf_valid,
    input logic         mz_hcb_pf_ready,
    input logic [463:0] mz_rrc_pf_prm,
    input logic         mz_hcb_rdreq_valid,
    input logic [  2:0] mz_dma_rdreq_ready,
    input logic [ 63:0] mz_hcb_rdreq_addr,
    input logic         mz_hcb_rdreq_first,
    input logic [ 15:0] mz_hcb_rdreq_area,
    input logic         mz_hcb_wrreq_valid,
    input logic [ 15:0] mz_hcb_wrreq_tag,
    input logic         mz_hcb_wrreq_last,
    input logic [  3:0] mz_dma_wrrsp_valid,
    input logic [ 15:0] mz_dma_wrrsp_tag
);

  `include "mz_defs.vh"

  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 16;
  localparam int MAX_BEATS = 64;
  localparam int IDS = 16;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire lite_aw_fire = s_axil_awvalid && s_axil_awready;
  wire lite_w_fire = s_axil_wvalid && s_axil_wready;
  wire lite_b_fire = s_axil_bvalid && s_axil_bready;
  wire lite_ar_fire = s_axil_arvalid && s_axil_arready;
  wire lite_r_fire = s_axil_rvalid && s_axil_rready;
  wire stream_fire = s_axis_llr_tvalid && s_axis_llr_tready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axis_llr_tready && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
                 !m_axi_arvalid && !m_axi_rready && !s_axil_awready && !s_axil_wready &&
                 !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid && irq == 8'd0)
  else mz_check_pkg::fail("ldpc_top: a_quiet_in_reset");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_llr_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
                   m_axi_rready, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                   s_axil_rvalid, irq}))
  else mz_check_pkg::fail("ldpc_top: a_known_outputs");

  // AXI4 REQUESTS
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
               m_axi_arprot}))
  else mz_check_pkg::fail("ldpc_top: a_ar_held");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
               m_axi_awprot}))
  else mz_check_pkg::fail("ldpc_top: a_aw_held");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else mz_check_pkg::fail("ldpc_top: a_w_held");

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
                        m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 &&
                        m_axi_araddr[5:0] == 6'd0 && m_axi_arlen < 8'(MAX_BEATS) &&
                        {1'b0, m_axi_araddr[11:6]} + m_axi_arlen < 8'd64)
  else mz_check_pkg::fail("ldpc_top: a_ar_form");

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 &&
                        m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 &&
                        m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen < 8'(MAX_BEATS) &&
                        {1'b0, m_axi_awaddr[11:6]} + m_axi_awlen < 8'd64)
  else mz_check_pkg::fail("ldpc_top: a_aw_form");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid <= 4'd2)
  else mz_check_pkg::fail("ldpc_top: a_ar_id");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid <= 4'd8)
  else mz_check_pkg::fail("ldpc_top: a_aw_id");

  // The write data of a burst is staged before its address goes out, so W has no bubbles.
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !m_axi_wlast |=> m_axi_wvalid)
  else mz_check_pkg::fail("ldpc_top: a_w_no_gap");

  // AXI4 RESPONSES FROM THE MEMORY
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  else mz_check_pkg::fail("ldpc_top: a_r_held");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}))
  else mz_check_pkg::fail("ldpc_top: a_b_held");

  // OUTSTANDING BURSTS PER ID
  int reads_open[IDS];
  int writes_open[IDS];
  int reads_total;
  int writes_total;
  int aw_lens[$];
  int w_lens[$];
  int w_beats;
  logic w_len_bad;
  logic r_unexpected;
  logic b_unexpected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (reads_open[i]) reads_open[i] <= 0;
      foreach (writes_open[i]) writes_open[i] <= 0;
      reads_total  <= 0;
      writes_total <= 0;
      aw_lens.delete();
      w_lens.delete();
      w_beats      <= 0;
      w_len_bad    <= 1'b0;
      r_unexpected <= 1'b0;
      b_unexpected <= 1'b0;
    end else begin
      r_unexpected <= r_fire && reads_open[m_axi_rid] == 0;
      b_unexpected <= b_fire && writes_open[m_axi_bid] == 0;
      for (int id = 0; id < IDS; id++) begin
        reads_open[id] <= reads_open[id] + int'(ar_fire && m_axi_arid == id) -
            int'(r_fire && m_axi_rlast && m_axi_rid == id);
        writes_open[id] <= writes_open[id] + int'(aw_fire && m_axi_awid == id) -
            int'(b_fire && m_axi_bid == id);
      end
      reads_total <= reads_total + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      writes_total <= writes_total + int'(aw_fire) - int'(b_fire);

      w_len_bad <= 1'b0;
      if (aw_fire) aw_lens.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        w_len_bad <= (aw_lens[0] != w_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_total <= MAX_READS)
  else mz_check_pkg::fail("ldpc_top: a_reads_bounded");

  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) writes_total <= MAX_WRITES)
  else mz_check_pkg::fail("ldpc_top: a_writes_bounded");

  a_w_len :
  assert property (@(posedge clk) disable iff (!rst_n) !w_len_bad)
  else mz_check_pkg::fail("ldpc_top: a_w_len");

  a_w_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) w_beats < MAX_BEATS)
  else mz_check_pkg::fail("ldpc_top: a_w_beats_bounded");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !r_unexpected)
  else mz_check_pkg::fail("ldpc_top: a_r_expected");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !b_unexpected)
  else mz_check_pkg::fail("ldpc_top: a_b_expected");

  // AXI4-LITE
  a_lite_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid &&
      $stable({s_axil_awaddr, s_axil_awprot}))
  else mz_check_pkg::fail("ldpc_top: a_lite_aw_held");

  a_lite_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}))
  else mz_check_pkg::fail("ldpc_top: a_lite_w_held");

  a_lite_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid &&
      $stable({s_axil_araddr, s_axil_arprot}))
  else mz_check_pkg::fail("ldpc_top: a_lite_ar_held");

  a_lite_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else mz_check_pkg::fail("ldpc_top: a_lite_b_held");

  a_lite_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
  else mz_check_pkg::fail("ldpc_top: a_lite_r_held");

  // A refused ring base write answers SLVERR, which the JFE checker ties to the refusal
  a_lite_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10) and
      (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else mz_check_pkg::fail("ldpc_top: a_lite_okay");

  // The slave serves one transaction at a time, so each channel pair has at most one open.
  int lite_aw_open;
  int lite_w_open;
  int lite_ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_aw_open <= 0;
      lite_w_open  <= 0;
      lite_ar_open <= 0;
    end else begin
      lite_aw_open <= lite_aw_open + int'(lite_aw_fire) - int'(lite_b_fire);
      lite_w_open  <= lite_w_open + int'(lite_w_fire) - int'(lite_b_fire);
      lite_ar_open <= lite_ar_open + int'(lite_ar_fire) - int'(lite_r_fire);
    end
  end

  a_lite_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) lite_aw_open <= 1 && lite_w_open <= 1)
  else mz_check_pkg::fail("ldpc_top: a_lite_one_write");

  a_lite_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) lite_ar_open <= 1)
  else mz_check_pkg::fail("ldpc_top: a_lite_one_read");

  a_lite_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> lite_aw_open == 1 && lite_w_open == 1)
  else mz_check_pkg::fail("ldpc_top: a_lite_b_after_write");

  a_lite_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> lite_ar_open == 1)
  else mz_check_pkg::fail("ldpc_top: a_lite_r_after_read");

  // LLR INGRESS
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid &&
      $stable({s_axis_llr_tdata, s_axis_llr_tuser, s_axis_llr_tlast}))
  else mz_check_pkg::fail("ldpc_top: a_stream_held");

  // The tag is the same on every beat of a packet.
  logic       in_packet;
  logic [7:0] packet_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      packet_tag <= 8'd0;
    end else if (stream_fire) begin
      in_packet  <= !s_axis_llr_tlast;
      packet_tag <= s_axis_llr_tuser;
    end
  end

  a_stream_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_fire && in_packet |-> s_axis_llr_tuser == packet_tag)
  else mz_check_pkg::fail("ldpc_top: a_stream_tag_steady");

  // ENCODE RECORD AFTER ITS OUTPUT
  // An encode job completes only once every output request of it has its last burst in AW, so
  // the record, written later on the same ID, cannot pass the output.
  localparam int OUTPUT_CLIENT = 2;
  int output_jobs[$];
  logic record_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_jobs.delete();
      record_early <= 1'b0;
    end else begin
      record_early <= 1'b0;
      if (mz_dma_wrreq_issued[OUTPUT_CLIENT] && output_jobs.size() > 0) begin
        void'(output_jobs.pop_front());
      end
      if (mz_rmt_wrreq_valid && mz_dma_wrreq_ready[OUTPUT_CLIENT]) begin
        output_jobs.push_back(int'(mz_rmt_wrreq_tag[5:0]));
      end
      if (mz_rmt_done_valid && mz_jfe_enc_done_ready) begin
        foreach (output_jobs[i]) begin
          if (output_jobs[i] == int'(mz_rmt_done_job)) record_early <= 1'b1;
        end
      end
    end
  end

  a_encode_record_after_output :
  assert property (@(posedge clk) disable iff (!rst_n) !record_early)
  else mz_check_pkg::fail("ldpc_top: a_encode_record_after_output");

  // HARQ WRITE-BACK OPEN AT THE NEXT PREFETCH
  // Every block passes the prefetch handshake in stream order, HARQ or not, and its write-back is
  // pending from then until the response of its last write request. When a block's first
  // prefetch request is taken, each earlier pending write-back overlapping the block's area must
  // hold an open hazard entry with its tag, or the read could pass the write. A block with
  // HARQ_KEEP writes nothing back, so it is never pending.
  localparam int HARQ_WRITE_CLIENT = 0;
  localparam int HARQ_READ_CLIENT = 1;

  typedef struct {
    int unsigned     serial;
    int unsigned     tag;
    longint unsigned first;  // beats
    longint unsigned last;
  } harq_block_t;

  typedef struct {
    int unsigned tag;
    bit          last;
  } harq_write_t;

  harq_block_t harq_pending[$];
  harq_write_t harq_writes[$];  // write-back requests in response order
  int unsigned harq_reads[$];  // serials of blocks whose first prefetch request is still to come
  int unsigned harq_serial;
  logic        harq_unguarded;
  logic        harq_response_unknown;

  wire [15:0] pf_ncb = mz_rrc_pf_prm[MZ_P_NCB+:16];
  wire [15:0] pf_tag = {2'b00, mz_rrc_pf_prm[MZ_P_JOB+:6], mz_rrc_pf_prm[MZ_P_CB+:8]};
  wire        pf_harq = mz_rrc_pf_prm[MZ_P_HARQ_EN];
  wire        pf_read = pf_harq && !mz_rrc_pf_prm[MZ_P_NEW_DATA];

  logic [HZ_N-1:0] hz_open;
  logic [    15:0] hz_tag  [HZ_N];

  assign hz_open = u_dma.u_hz.open_q;

  for (genvar entry = 0; entry < HZ_N; entry++) begin : g_hz
    assign hz_tag[entry] = u_dma.u_hz.g_entry[entry].tag_q;
  end

  function automatic bit harq_guarded(int unsigned tag);
    for (int entry = 0; entry < HZ_N; entry++) begin
      if (hz_open[entry] && int'(hz_tag[entry]) == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_pending.delete();
      harq_writes.delete();
      harq_reads.delete();
      harq_serial           <= 0;
      harq_unguarded        <= 1'b0;
      harq_response_unknown <= 1'b0;
    end else begin
      harq_unguarded        <= 1'b0;
      harq_response_unknown <= 1'b0;

      // responses of this cycle count as answered
      if (mz_dma_wrrsp_valid[HARQ_WRITE_CLIENT]) begin
        if (harq_writes.size() == 0 || harq_writes[0].tag != int'(mz_dma_wrrsp_tag)) begin
          harq_response_unknown <= 1'b1;
        end else begin
          if (harq_writes[0].last) begin
            int found[$];
            found = harq_pending.find_first_index(x) with (x.tag == harq_writes[0].tag);
            if (found.size() > 0) harq_pending.delete(found[0]);
          end
          void'(harq_writes.pop_front());
        end
      end

      if (mz_hcb_rdreq_valid && mz_dma_rdreq_ready[HARQ_READ_CLIENT] && mz_hcb_rdreq_first) begin
        longint unsigned first;
        longint unsigned last;
        int unsigned     serial;
        first = mz_hcb_rdreq_addr >> 6;
        last = first + mz_hcb_rdreq_area;
        serial = (harq_reads.size() > 0) ? harq_reads.pop_front() : harq_serial;
        foreach (harq_pending[i]) begin
          if (harq_pending[i].serial < serial && harq_pending[i].first < last &&
              first < harq_pending[i].last && !harq_guarded(harq_pending[i].tag)) begin
            harq_unguarded <= 1'b1;
          end
        end
      end

      if (mz_hcb_wrreq_valid && mz_dma_wrreq_ready[HARQ_WRITE_CLIENT]) begin
        harq_write_t write;
        write.tag  = int'(mz_hcb_wrreq_tag);
        write.last = mz_hcb_wrreq_last;
        harq_writes.push_back(write);
      end

      if (mz_rrc_pf_valid && mz_hcb_pf_ready) begin
        if (pf_harq && !mz_rrc_pf_prm[MZ_P_HARQ_KEEP]) begin
          harq_block_t block;
          block.serial = harq_serial;
          block.tag    = int'(pf_tag);
          block.first  = mz_rrc_pf_prm[MZ_P_HARQ_ADDR+:64] >> 6;
          block.last   = block.first + pf_ncb[15:6] + {15'd0, |pf_ncb[5:0]};
          harq_pending.push_back(block);
        end
        if (pf_read && pf_ncb != 16'd0) harq_reads.push_back(harq_serial);
        harq_serial <= harq_serial + 1;
      end
    end
  end

  a_harq_write_open_at_read :
  assert property (@(posedge clk) disable iff (!rst_n) !harq_unguarded)
  else mz_check_pkg::fail("ldpc_top: a_harq_write_open_at_read");

  a_harq_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !harq_response_unknown)
  else mz_check_pkg::fail("ldpc_top: a_harq_response_known");

  c_harq_read_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_rdreq_valid && mz_dma_rdreq_ready[HARQ_READ_CLIENT] && mz_hcb_rdreq_first &&
      (hz_open != '0));

endmodule

bind mz_ldpc_top mz_ldpc_top_checker #(.HZ_N(NUM_ENGINES + 2)) u_port_checker (.*);
