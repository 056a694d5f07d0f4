module mz_top_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_llr_tvalid,
    input logic         s_axis_llr_tready,
    input logic [511:0] s_axis_llr_tdata,
    input logic [  7:0] s_axis_llr_tuser,
    input logic         s_axis_llr_tlast,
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
    input logic [  7:0] irq
);

  import mz_top_pkg::*;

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

  wire [88:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  wire [88:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  wire [576:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [5:0] b_payload = {m_axi_bid, m_axi_bresp};
  wire [518:0] r_payload = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
  wire [520:0] stream_payload = {s_axis_llr_tdata, s_axis_llr_tuser, s_axis_llr_tlast};

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready &&
      !s_axis_llr_tready && !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
      !s_axil_arready && !s_axil_rvalid && irq == 8'h00)
  else fail("a valid, ready or interrupt output is high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, s_axis_llr_tready,
       s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}))
  else fail("a handshake or interrupt output is unknown");

  // AXI4 MASTER
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(aw_payload))
  else fail("AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(w_payload))
  else fail("W dropped or changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(ar_payload))
  else fail("AR dropped or changed before ARREADY");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(b_payload))
  else fail("memory model: B dropped or changed before BREADY");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(r_payload))
  else fail("memory model: R dropped or changed before RREADY");

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(aw_payload))
  else fail("AW payload unknown");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(ar_payload))
  else fail("AR payload unknown");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |->
      !$isunknown({m_axi_wstrb, m_axi_wlast}))
  else fail("WSTRB or WLAST unknown");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awburst == 2'b01 && m_axi_awsize == 3'd6 && m_axi_awaddr[5:0] == 0 &&
      m_axi_awlen < 8'd64 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
      {1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]} < 7'd64)
  else fail($sformatf("write burst shape: addr %h len %0d size %0d burst %0d cache %b prot %b",
                      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                      m_axi_awprot));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arburst == 2'b01 && m_axi_arsize == 3'd6 && m_axi_araddr[5:0] == 0 &&
      m_axi_arlen < 8'd64 && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 &&
      {1'b0, m_axi_araddr[11:6]} + {1'b0, m_axi_arlen[5:0]} < 7'd64)
  else fail($sformatf("read burst shape: addr %h len %0d size %0d burst %0d cache %b prot %b",
                      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                      m_axi_arprot));

  a_aw_ids :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid <= 4'd8)
  else fail($sformatf("write ID %0d is not a queue or HARQ write-back ID", m_axi_awid));

  a_ar_ids :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid <= 4'd2)
  else fail($sformatf("read ID %0d is not a read client's ID", m_axi_arid));

  // Burst lengths, outstanding counts and response IDs
  int unsigned aw_lens[$];
  int unsigned w_lens[$];
  int unsigned w_beats;
  int reads_out[16];
  int writes_out[16];
  int reads_total;
  int writes_total;
  int r_beats[16];
  int unsigned ar_lens[16][$];

  // Read bursts each client can have outstanding by design, and their sum
  localparam int READS_DESC_CAP = 4;
  localparam int READS_HARQ_CAP = 13;
  localparam int READS_ENC_CAP = 10;
  localparam int READS_SUM = READS_DESC_CAP + READS_HARQ_CAP + READS_ENC_CAP;

  function automatic int sum16(int values[16]);
    int total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beats = 0;
      foreach (reads_out[i]) begin
        reads_out[i] = 0;
        writes_out[i] = 0;
        r_beats[i] = 0;
        ar_lens[i].delete();
      end
    end else begin
      if (aw_fire) begin
        aw_lens.push_back(m_axi_awlen + 1);
        writes_out[m_axi_awid]++;
      end
      if (ar_fire) begin
        ar_lens[m_axi_arid].push_back(m_axi_arlen + 1);
        reads_out[m_axi_arid]++;
      end
      if (w_fire) begin
        if ($isunknown(m_axi_wdata & strobe_mask(m_axi_wstrb)))
          fail("W data unknown under its strobes");
        w_beats++;
        if (m_axi_wlast) begin
          w_lens.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lens.size() != 0 && w_lens.size() != 0) begin
        automatic int unsigned expected_beats = aw_lens.pop_front();
        automatic int unsigned seen_beats = w_lens.pop_front();
        check(expected_beats == seen_beats, $sformatf("write burst of %0d beats has WLAST on beat %0d",
                                                     expected_beats, seen_beats));
      end
      if (w_fire && !m_axi_wlast && aw_lens.size() != 0) begin
        check(w_beats < aw_lens[0], $sformatf("write burst of %0d beats has no WLAST on its last beat",
                                             aw_lens[0]));
      end
      if (b_fire) begin
        check(writes_out[m_axi_bid] > 0, $sformatf("memory model: B on ID %0d with no write outstanding",
                                                  m_axi_bid));
        if (writes_out[m_axi_bid] > 0) writes_out[m_axi_bid]--;
      end
      if (r_fire) begin
        automatic int id = m_axi_rid;
        if (ar_lens[id].size() == 0) begin
          fail($sformatf("memory model: R on ID %0d with no read outstanding", id));
        end else begin
          r_beats[id]++;
          check(m_axi_rlast == (r_beats[id] == ar_lens[id][0]), $sformatf(
                "memory model: RLAST %0b on beat %0d of %0d", m_axi_rlast, r_beats[id],
                ar_lens[id][0]));
          if (m_axi_rlast || r_beats[id] == ar_lens[id][0]) begin
            void'(ar_lens[id].pop_front());
            r_beats[id] = 0;
            reads_out[id]--;
          end
        end
      end
      reads_total = sum16(reads_out);
      writes_total = sum16(writes_out);
      if (!passed(reads_total <= MZ_MAX_RD_OUTSTANDING))
        fail($sformatf("%0d read bursts outstanding", reads_total));
      if (!passed(writes_total <= MZ_MAX_WR_OUTSTANDING))
        fail($sformatf("%0d write bursts outstanding", writes_total));
`ifndef MZ_LOOPBACK
      // The loop-back stand-in spreads 32 reads over the IDs at random, so these hold for the
      // block alone.
      if (!passed(reads_out[MZ_RID_DESC] <= READS_DESC_CAP)) fail($sformatf(
            "%0d descriptor fetches outstanding, above the cap of %0d", reads_out[MZ_RID_DESC],
            READS_DESC_CAP));
      if (!passed(reads_out[MZ_RID_HARQ] <= READS_HARQ_CAP)) fail($sformatf(
            "%0d HARQ prefetch bursts outstanding, above the cap of %0d", reads_out[MZ_RID_HARQ],
            READS_HARQ_CAP));
      if (!passed(reads_out[MZ_RID_ENC] <= READS_ENC_CAP)) fail($sformatf(
            "%0d encoder input bursts outstanding, above the cap of %0d", reads_out[MZ_RID_ENC],
            READS_ENC_CAP));
      if (!passed(reads_total <= READS_SUM)) fail($sformatf(
            "%0d read bursts outstanding, above the sum of the read clients' caps, %0d",
            reads_total, READS_SUM));
`endif
    end
  end

  function automatic logic [511:0] strobe_mask(logic [63:0] strobe);
    logic [511:0] mask;
    for (int i = 0; i < 64; i++) mask[8*i+:8] = {8{strobe[i]}};
    return mask;
  endfunction

  // AXI4-LITE SLAVE
  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(s_axil_bresp))
  else fail("AXI4-Lite B dropped or changed before BREADY");

  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
  else fail("AXI4-Lite R dropped or changed before RREADY");

  a_lite_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable({s_axil_awaddr, s_axil_awprot}))
  else fail("host: AXI4-Lite AW dropped or changed before AWREADY");

  a_lite_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}))
  else fail("host: AXI4-Lite W dropped or changed before WREADY");

  a_lite_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable({s_axil_araddr, s_axil_arprot}))
  else fail("host: AXI4-Lite AR dropped or changed before ARREADY");

  a_lite_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |->
      !$isunknown({s_axil_rdata, s_axil_rresp}))
  else fail("AXI4-Lite read data unknown");

  a_lite_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else fail("AXI4-Lite read answered with an error");

  // A response needs its request, one transaction at a time
  int lite_aw_count;
  int lite_w_count;
  int lite_ar_count;
  logic [11:0] lite_aw_addr;
  logic [31:0] lite_w_data;
  logic [3:0] lite_w_strb;
  logic [11:0] base_write_addr;
  logic [31:0] base_write_data;
  bit base_write_due;
  logic [11:0] ring_write_addr;
  logic [31:0] ring_write_data;
  bit ring_write_due;
  logic [11:0] lite_ar_addr;

  function automatic bit is_base_offset(logic [11:0] addr);
    logic [11:0] offset = (addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE;
    return addr >= MZ_R_QUEUE && addr < MZ_R_QUEUE + 8 * MZ_R_QUEUE_STRIDE &&
        (offset == MZ_RQ_SQ_BASE_LO || offset == MZ_RQ_SQ_BASE_HI || offset == MZ_RQ_CQ_BASE_LO ||
         offset == MZ_RQ_CQ_BASE_HI);
  endfunction

  function automatic bit is_cq_ring_offset(logic [11:0] addr);
    logic [11:0] offset = (addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE;
    return addr >= MZ_R_QUEUE && addr < MZ_R_QUEUE + 8 * MZ_R_QUEUE_STRIDE &&
        (offset == MZ_RQ_CQ_TAIL || offset == MZ_RQ_CQ_SIZE);
  endfunction

  // A ring base write, and a CQ_TAIL or CQ_SIZE write while a record is out, may be refused with
  // SLVERR, and takes effect only with OKAY
  a_lite_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |->
      s_axil_bresp == 2'b00 ||
      ((is_base_offset(lite_aw_addr) || is_cq_ring_offset(lite_aw_addr)) && s_axil_bresp == 2'b10))
  else fail("AXI4-Lite write answered with an error");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_aw_count = 0;
      lite_w_count = 0;
      lite_ar_count = 0;
      base_write_due = 0;
      ring_write_due = 0;
    end else begin
      // A register write is taken as done once its address and data are both in
      if (lite_aw_fire) begin
        lite_aw_count++;
        lite_aw_addr = s_axil_awaddr;
      end
      if (lite_w_fire) begin
        lite_w_count++;
        lite_w_data = s_axil_wdata;
        lite_w_strb = s_axil_wstrb;
      end
      if ((lite_aw_fire || lite_w_fire) && lite_aw_count > 0 && lite_w_count > 0)
        snoop_register(lite_aw_addr, lite_w_data, lite_w_strb);
      if (lite_ar_fire) begin
        lite_ar_count++;
        lite_ar_addr = s_axil_araddr;
      end
      if (lite_b_fire) begin
        check(lite_aw_count > 0 && lite_w_count > 0, "AXI4-Lite B before its address and data");
        if (base_write_due && s_axil_bresp == 2'b00) apply_base(base_write_addr, base_write_data);
        if (ring_write_due && s_axil_bresp == 2'b00) take_cq_ring(ring_write_addr, ring_write_data);
        base_write_due = 0;
        ring_write_due = 0;
        lite_aw_count--;
        lite_w_count--;
      end
      if (lite_r_fire) begin
        check(lite_ar_count > 0, "AXI4-Lite R before its address");
        lite_ar_count--;
`ifndef MZ_LOOPBACK
        check_sq_head(lite_ar_addr, s_axil_rdata);
`endif
      end
      check(lite_aw_count <= 1 && lite_w_count <= 1 && lite_ar_count <= 1,
            "AXI4-Lite slave accepted a second request before answering the first");
    end
  end

  // AXI4-STREAM
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready
      |=> s_axis_llr_tvalid && $stable(stream_payload))
  else fail("demapper: TVALID dropped or beat changed before TREADY");

  logic in_packet;
  logic [7:0] packet_tag;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (stream_fire) begin
      if (in_packet)
        check(s_axis_llr_tuser == packet_tag, $sformatf("demapper: TUSER %0d inside a packet of tag %0d",
                                                       s_axis_llr_tuser, packet_tag));
      packet_tag <= s_axis_llr_tuser;
      in_packet <= !s_axis_llr_tlast;
    end
  end

  // COMPLETION ORDER IN MEMORY
  // Ring registers are taken from the register writes; a record goes to the slot after
  // the previous record of its queue with the next ring index, or rewrites that record.
  longint unsigned sq_base[8];
  int cq_tail[8];
  int cq_head[8];
  bit irq_enable[8];
  bit enabled[8];
  bit data_error_due[8];  // an error response on the queue's ID not yet in a record
  bit tail_uncertain[8];
  bit record_reports_error[8][$];  // DATA_WR_ERR of each record written and not yet answered
  bit halted[8];
  int irq_stable[8];
  bit irq_expected_last[8];
  longint unsigned cq_base[8];
  int cq_size[8];
  int sq_size[8];
  int next_slot[8];
  int next_index[8];
  int last_slot[8];
  int failed_slot[8];
  int unsigned record_failures[8];
  int unsigned failures_seen[8];
  int last_index[8];
  bit any_record[8];
  int records_open[8];  // records whose AW is in and whose data is not yet checked
  bit tail_due[8];  // a taken CQ_TAIL write waiting for the records issued before it
  int tail_due_value[8];
  int sq_tail[8];
  int sq_fetched[8];  // one past the last entry whose descriptor beat has come back
  typedef struct {
    int q;
    longint unsigned addr;
  } write_note_t;
  write_note_t aw_notes[$];  // accepted write addresses not yet matched with data
  logic [511:0] w_first_data[$];  // first beats of write bursts not yet matched
  logic [63:0] w_first_strobe[$];
  bit w_in_burst;
  int unsigned records_checked;

  function automatic void apply_base(logic [11:0] addr, logic [31:0] data);
    int q = (addr - MZ_R_QUEUE) / MZ_R_QUEUE_STRIDE;
    case ((addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE)
      MZ_RQ_SQ_BASE_LO: sq_base[q][31:0] = data;
      MZ_RQ_SQ_BASE_HI: sq_base[q][63:32] = data;
      MZ_RQ_CQ_BASE_LO: cq_base[q][31:0] = data;
      MZ_RQ_CQ_BASE_HI: cq_base[q][63:32] = data;
      default: ;
    endcase
  endfunction

  function automatic void snoop_register(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    int q;
    logic [11:0] offset;
    if (addr < MZ_R_QUEUE || addr >= MZ_R_QUEUE + 8 * MZ_R_QUEUE_STRIDE || strobe != 4'hF) return;
    q = (addr - MZ_R_QUEUE) / MZ_R_QUEUE_STRIDE;
    offset = (addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE;
    // Ring addresses, sizes and the hardware's pointers take writes only while disabled
    case (offset)
      MZ_RQ_SQ_BASE_LO, MZ_RQ_SQ_BASE_HI, MZ_RQ_CQ_BASE_LO, MZ_RQ_CQ_BASE_HI:
      if (!enabled[q]) begin
        base_write_addr = addr;
        base_write_data = data;
        base_write_due = 1;
      end
      MZ_RQ_SQ_SIZE: if (!enabled[q]) sq_size[q] = data;
      MZ_RQ_CQ_SIZE, MZ_RQ_CQ_TAIL:
      if (!enabled[q]) begin
        ring_write_addr = addr;
        ring_write_data = data;
        ring_write_due = 1;
      end
      MZ_RQ_SQ_HEAD:
      if (!enabled[q]) begin
        next_index[q] = data;
        any_record[q] = 0;
        sq_fetched[q] = data;
      end
      MZ_RQ_SQ_TAIL: sq_tail[q] = data;
      MZ_RQ_CQ_HEAD: begin
        cq_head[q] = data;
        tail_uncertain[q] = 0;
      end
      MZ_RQ_IRQ_EN: irq_enable[q] = data[0];
      MZ_RQ_CTRL: begin
        if (data[MZ_QCTRL_ENABLE] && (sq_size[q] < 2 || cq_size[q] < 2)) halted[q] = 1;
        enabled[q] = data[MZ_QCTRL_ENABLE];
      end
      default: ;
    endcase
  endfunction

  // A taken CQ_TAIL write moves the slot model once the records issued before it are checked
  function automatic void set_tail(int q, int value);
    next_slot[q] = value;
    any_record[q] = 0;
  endfunction

  function automatic void take_cq_ring(logic [11:0] addr, logic [31:0] data);
    int q = (addr - MZ_R_QUEUE) / MZ_R_QUEUE_STRIDE;
    if ((addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE == MZ_RQ_CQ_SIZE) begin
      cq_size[q] = data;
      return;
    end
    cq_tail[q] = data;
    if (records_open[q] == 0) begin
      set_tail(q, data);
    end else begin
      tail_due[q] = 1;
      tail_due_value[q] = data;
    end
  endfunction

  // SQ HEAD
  // Software may write a slot again once SQ_HEAD has passed it, so SQ_HEAD must stay at or behind
  // the first entry whose descriptor beat has not come back. Both lie between the last head and
  // SQ_TAIL, so their distances to SQ_TAIL are compared.
  function automatic void check_sq_head(logic [11:0] addr, logic [31:0] data);
    int q = (addr - MZ_R_QUEUE) / MZ_R_QUEUE_STRIDE;
    int size;
    if (addr < MZ_R_QUEUE || addr >= MZ_R_QUEUE + 8 * MZ_R_QUEUE_STRIDE ||
        (addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE != MZ_RQ_SQ_HEAD || sq_size[q] < 2)
      return;
    size = sq_size[q];
    if (!passed((sq_tail[q] - int'(data) + size) % size >= (sq_tail[q] - sq_fetched[q] + size) % size))
      fail($sformatf("queue %0d: SQ_HEAD reads %0d with SQ_TAIL %0d, past entry %0d, whose descriptor has not come back",
                     q, data, sq_tail[q], sq_fetched[q]));
  endfunction

  function automatic int ring_of(longint unsigned addr);
    for (int q = 0; q < 8; q++)
    if (cq_size[q] > 1 && addr >= cq_base[q] && addr < cq_base[q] + 64 * cq_size[q]) return q;
    return -1;
  endfunction

  function automatic void check_record(write_note_t note, logic [511:0] data, logic [63:0] strobe);
    int q = note.q;
    int slot = int'((note.addr - cq_base[q]) / 64);
    int index = data[MZ_C_SQ_INDEX+:16];
    int queue_field = data[MZ_C_QUEUE+:3];
    bit rewrite;
    bit advance;
    records_checked++;
    check(strobe == '1, $sformatf("queue %0d record written with strobes %h", q, strobe));
    check(queue_field == q, $sformatf("record in ring %0d names queue %0d", q, queue_field));
    rewrite = any_record[q] && slot == last_slot[q] && index == last_index[q];
    advance = slot == next_slot[q] && index == next_index[q];
    // A failed record leaves CQ_TAIL at its slot, where the next record goes
    if (record_failures[q] != failures_seen[q]) begin
      advance = advance || (slot == failed_slot[q] && index == next_index[q]);
      failures_seen[q] = record_failures[q];
    end
    check(rewrite || advance, $sformatf(
          "queue %0d record for ring index %0d at slot %0d, expected index %0d at slot %0d", q,
          index, slot, next_index[q], next_slot[q]));
    record_reports_error[q].push_back(data[MZ_C_DATA_WR_ERR]);
    last_slot[q] = slot;
    last_index[q] = index;
    any_record[q] = 1;
    next_slot[q] = (slot + 1) % (cq_size[q] > 0 ? cq_size[q] : 1);
    next_index[q] = (index + 1) % (sq_size[q] > 0 ? sq_size[q] : 1);
    records_open[q]--;
    if (records_open[q] == 0 && tail_due[q]) begin
      set_tail(q, tail_due_value[q]);
      tail_due[q] = 0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (cq_base[q]) begin
        cq_base[q] = 0;
        cq_size[q] = 0;
        sq_size[q] = 0;
        next_slot[q] = 0;
        next_index[q] = 0;
        any_record[q] = 0;
        failures_seen[q] = 0;
        records_open[q] = 0;
        tail_due[q] = 0;
        sq_tail[q] = 0;
        sq_fetched[q] = 0;
      end
      aw_notes.delete();
      w_first_data.delete();
      w_first_strobe.delete();
      w_in_burst = 0;
    end else begin
      if (aw_fire) begin
        write_note_t note;
        note.q = ring_of(m_axi_awaddr);
        note.addr = m_axi_awaddr;
        aw_notes.push_back(note);
        if (note.q >= 0) begin
          records_open[note.q]++;
          check(m_axi_awid == 4'(note.q), $sformatf("queue %0d record written with ID %0d",
                                                    note.q, m_axi_awid));
          check(m_axi_awlen == 0, $sformatf("queue %0d record burst of %0d beats", note.q,
                                            m_axi_awlen + 1));
        end
      end
      if (w_fire) begin
        if (!w_in_burst) begin
          w_first_data.push_back(m_axi_wdata);
          w_first_strobe.push_back(m_axi_wstrb);
        end
        w_in_burst = !m_axi_wlast;
      end
      while (aw_notes.size() != 0 && w_first_data.size() != 0) begin
        automatic write_note_t note = aw_notes.pop_front();
        automatic logic [511:0] data = w_first_data.pop_front();
        automatic logic [63:0] strobe = w_first_strobe.pop_front();
        if (note.q >= 0) check_record(note, data, strobe);
      end
    end
  end

  // INTERRUPTS
  // The tail moves on the OKAY response of a record write, and the line must follow within
  // IRQ_LAG cycles. A queue that may have halted (record write or descriptor read error,
  // ring too small) is no longer checked.
  localparam int IRQ_LAG = 16;
  write_note_t b_notes[16][$];
  longint unsigned r_notes[16][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < 8; q++) begin
        sq_base[q] = 0;
        cq_tail[q] = 0;
        cq_head[q] = 0;
        irq_enable[q] = 0;
        enabled[q] = 0;
        data_error_due[q] = 0;
        tail_uncertain[q] = 0;
        record_reports_error[q].delete();
        halted[q] = 0;
        record_failures[q] = 0;
        irq_stable[q] = 0;
        irq_expected_last[q] = 0;
      end
      foreach (b_notes[i]) begin
        b_notes[i].delete();
        r_notes[i].delete();
      end
    end else begin
      if (aw_fire) begin
        automatic write_note_t note;
        note.q = ring_of(m_axi_awaddr);
        note.addr = m_axi_awaddr;
        b_notes[m_axi_awid].push_back(note);
      end
      if (b_fire && b_notes[m_axi_bid].size() != 0) begin
        automatic write_note_t note = b_notes[m_axi_bid].pop_front();
        automatic bit reports_error = 0;
        if (note.q >= 0 && record_reports_error[note.q].size() != 0)
          reports_error = record_reports_error[note.q].pop_front();
        // After a data error the record may be written more than once, and which OKAY
        // moves the tail is left open, so the line is not checked until software has
        // taken that record. Jobs of one queue share its ID, so the error is taken as
        // reported only by a record with DATA_WR_ERR.
        if (note.q < 0) begin
          if (m_axi_bresp != 2'b00 && m_axi_bid < 8) data_error_due[m_axi_bid] = 1;
        end else if (m_axi_bresp != 2'b00) begin
          halted[note.q] = 1;
          failed_slot[note.q] = int'((note.addr - cq_base[note.q]) / 64);
          record_failures[note.q]++;
        end else begin
          cq_tail[note.q] = int'((note.addr - cq_base[note.q]) / 64 + 1) % cq_size[note.q];
          if (data_error_due[note.q]) tail_uncertain[note.q] = 1;
          if (reports_error) data_error_due[note.q] = 0;
        end
      end
      if (ar_fire) r_notes[m_axi_arid].push_back(m_axi_araddr);
      if (r_fire && r_notes[m_axi_rid].size() != 0) begin
        if (m_axi_rid == MZ_RID_DESC)
          for (int q = 0; q < 8; q++)
          if (sq_size[q] > 1 && r_notes[m_axi_rid][0] >= sq_base[q] &&
              r_notes[m_axi_rid][0] < sq_base[q] + 64 * sq_size[q])
            sq_fetched[q] = int'((r_notes[m_axi_rid][0] - sq_base[q]) / 64 + 1) % sq_size[q];
        if (m_axi_rid == MZ_RID_DESC && m_axi_rresp != 2'b00) begin
          for (int q = 0; q < 8; q++)
          if (sq_size[q] > 1 && r_notes[m_axi_rid][0] >= sq_base[q] &&
              r_notes[m_axi_rid][0] < sq_base[q] + 64 * sq_size[q])
            halted[q] = 1;
        end
        if (m_axi_rlast) void'(r_notes[m_axi_rid].pop_front());
      end
      for (int q = 0; q < 8; q++) begin
        automatic bit expected = irq_enable[q] && cq_tail[q] != cq_head[q];
        if (expected != irq_expected_last[q]) irq_stable[q] = 0;
        else if (irq_stable[q] < 100) irq_stable[q]++;
        irq_expected_last[q] = expected;
`ifndef MZ_LOOPBACK
        if (!halted[q] && !tail_uncertain[q] && irq_stable[q] >= IRQ_LAG)
          if (!passed(irq[q] == expected)) fail($sformatf(
                "irq[%0d] = %0b with IRQ_EN %0b, CQ_TAIL %0d and CQ_HEAD %0d", q, irq[q],
                irq_enable[q], cq_tail[q], cq_head[q]));
`endif
      end
    end
  end

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else fail("irq unknown");

endmodule
