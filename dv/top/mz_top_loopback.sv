module mz_top_loopback #(
    parameter int NUM_ENGINES = 2,
    parameter int LANES = 384,
    parameter int LLR_W = 8,
    parameter int HARQ_W = 8,
    parameter int JOBS_PER_QUEUE = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_axis_llr_tvalid,
    output logic         s_axis_llr_tready,
    input  logic [511:0] s_axis_llr_tdata,
    input  logic [  7:0] s_axis_llr_tuser,
    input  logic         s_axis_llr_tlast,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [511:0] m_axi_wdata,
    output logic [ 63:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [  3:0] m_axi_rid,
    input  logic [511:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         s_axil_awvalid,
    output logic         s_axil_awready,
    input  logic [ 11:0] s_axil_awaddr,
    input  logic [  2:0] s_axil_awprot,
    input  logic         s_axil_wvalid,
    output logic         s_axil_wready,
    input  logic [ 31:0] s_axil_wdata,
    input  logic [  3:0] s_axil_wstrb,
    output logic         s_axil_bvalid,
    input  logic         s_axil_bready,
    output logic [  1:0] s_axil_bresp,
    input  logic         s_axil_arvalid,
    output logic         s_axil_arready,
    input  logic [ 11:0] s_axil_araddr,
    input  logic [  2:0] s_axil_arprot,
    output logic         s_axil_rvalid,
    input  logic         s_axil_rready,
    output logic [ 31:0] s_axil_rdata,
    output logic [  1:0] s_axil_rresp,
    output logic [  7:0] irq
);

  import mz_top_pkg::*;

  localparam longint unsigned SCRATCH = 64'h0000_0007_0000_0000;

  // REGISTER FILE
  logic [31:0] registers[1024];
  logic aw_seen;
  logic w_seen;
  logic [11:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;

  assign s_axil_awready = rst_n && !aw_seen && !s_axil_bvalid;
  assign s_axil_wready = rst_n && !w_seen && !s_axil_bvalid;
  assign s_axil_arready = rst_n && !s_axil_rvalid && !s_axil_awvalid && !aw_seen;
  assign s_axil_bresp = 2'b00;
  assign s_axil_rresp = 2'b00;
  for (genvar q = 0; q < 8; q++) begin : g_irq
    localparam int Base = (MZ_R_QUEUE + q * MZ_R_QUEUE_STRIDE) >> 2;
    assign irq[q] = registers[Base+(MZ_RQ_IRQ_EN>>2)][0] &&
        registers[Base+(MZ_RQ_CQ_TAIL>>2)] != registers[Base+(MZ_RQ_CQ_HEAD>>2)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= '0;
      foreach (registers[i]) registers[i] <= '0;
    end else begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [3:0] strobe;
      logic aw_now;
      logic w_now;
      aw_now = aw_seen || (s_axil_awvalid && s_axil_awready);
      w_now = w_seen || (s_axil_wvalid && s_axil_wready);
      addr = aw_seen ? aw_addr : s_axil_awaddr;
      data = w_seen ? w_data : s_axil_wdata;
      strobe = w_seen ? w_strb : s_axil_wstrb;
      if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (aw_now && w_now && !s_axil_bvalid) begin
        for (int b = 0; b < 4; b++) if (strobe[b]) registers[addr[11:2]][8*b+:8] <= data[8*b+:8];
        s_axil_bvalid <= 1'b1;
        aw_seen <= 1'b0;
        w_seen <= 1'b0;
      end else begin
        aw_seen <= aw_now;
        w_seen <= w_now;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata <= s_axil_araddr == MZ_R_ID ? MZ_ID_VALUE : registers[s_axil_araddr[11:2]];
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // STREAM SINK
  int unsigned beats_taken;
  int unsigned packets_taken;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axis_llr_tready <= 1'b0;
    else s_axis_llr_tready <= $urandom_range(99, 0) < 70;
  end

  always_ff @(posedge clk) begin
    if (rst_n && s_axis_llr_tvalid && s_axis_llr_tready) begin
      beats_taken <= beats_taken + 1;
      if (s_axis_llr_tlast) packets_taken <= packets_taken + 1;
    end
  end

  // RANDOM MASTER
  // Writes bursts of counting data to a scratch area, then reads each one back once
  // its response has returned, on read IDs 0 to 2.
  typedef struct {
    longint unsigned addr;
    int len;
    int id;
  } master_burst_t;

  master_burst_t aw_queue[$];
  master_burst_t w_queue[$];
  master_burst_t b_wait[16][$];
  master_burst_t readable[$];
  master_burst_t r_wait[16][$];
  int w_beat;
  int r_beat[16];
  int writes_out;
  int reads_out;
  int unsigned bursts_written;
  int unsigned bursts_read;
  int unsigned data_errors;
  int unsigned error_responses;
  bit master_enable;
  int total_bursts = 60;
  int issued;

  function automatic logic [511:0] pattern(longint unsigned addr);
    logic [511:0] data;
    for (int i = 0; i < 16; i++) data[32*i+:32] = 32'(addr >> 6) * 16 + i;
    return data;
  endfunction

  initial begin
    master_enable = 0;
    void'($value$plusargs("LOOPBACK_BURSTS=%d", total_bursts));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_arvalid <= 1'b0;
      m_axi_bready <= 1'b0;
      m_axi_rready <= 1'b0;
      m_axi_wlast <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      readable.delete();
      foreach (b_wait[i]) b_wait[i].delete();
      foreach (r_wait[i]) r_wait[i].delete();
      w_beat <= 0;
      writes_out <= 0;
      reads_out <= 0;
      foreach (r_beat[i]) r_beat[i] <= 0;
    end else begin
      int writes_next;
      int reads_next;
      logic aw_busy;
      writes_next = writes_out;
      reads_next = reads_out;
      m_axi_bready <= $urandom_range(99, 0) < 80;
      m_axi_rready <= $urandom_range(99, 0) < 80;

      // New write burst
      if (master_enable && issued < total_bursts && aw_queue.size() < 2 && writes_out < 16) begin
        master_burst_t item;
        automatic int beats = $urandom_range(64, 1);
        automatic longint unsigned base = SCRATCH + 64 * $urandom_range(4000, 0);
        automatic int room = (4096 - (base & 64'hFFF)) / 64;
        item.addr = base;
        item.len = beats < room ? beats : room;
        item.id = $urandom_range(8, 0);
        aw_queue.push_back(item);
        w_queue.push_back(item);
        issued++;
        writes_next++;
      end

      // Address and data channels
      aw_busy = m_axi_awvalid;
      if (m_axi_awvalid && m_axi_awready) begin
        void'(aw_queue.pop_front());
        aw_busy = 1'b0;
        m_axi_awvalid <= 1'b0;
      end
      if (!aw_busy && aw_queue.size() != 0) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awid <= 4'(aw_queue[0].id);
        m_axi_awaddr <= aw_queue[0].addr;
        m_axi_awlen <= 8'(aw_queue[0].len - 1);
        m_axi_awsize <= 3'd6;
        m_axi_awburst <= 2'b01;
        m_axi_awcache <= 4'b0011;
        m_axi_awprot <= 3'b000;
      end

      if (m_axi_wvalid && m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
        if (m_axi_wlast) begin
          automatic master_burst_t item = w_queue.pop_front();
          b_wait[item.id].push_back(item);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end else if (!m_axi_wvalid && w_queue.size() != 0) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wdata <= pattern(w_queue[0].addr + 64 * w_beat);
        m_axi_wstrb <= '1;
        m_axi_wlast <= w_beat == w_queue[0].len - 1;
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (b_wait[m_axi_bid].size() == 0) begin
          data_errors <= data_errors + 1;
        end else begin
          readable.push_back(b_wait[m_axi_bid].pop_front());
          bursts_written <= bursts_written + 1;
        end
        if (m_axi_bresp != 0) error_responses <= error_responses + 1;
        writes_next--;
      end

      if (m_axi_arvalid && m_axi_arready) m_axi_arvalid <= 1'b0;
      if ((!m_axi_arvalid || m_axi_arready) && readable.size() != 0 && reads_out < 32) begin
        automatic master_burst_t item = readable.pop_front();
        item.id = $urandom_range(2, 0);
        r_wait[item.id].push_back(item);
        m_axi_arvalid <= 1'b1;
        m_axi_arid <= 4'(item.id);
        m_axi_araddr <= item.addr;
        m_axi_arlen <= 8'(item.len - 1);
        m_axi_arsize <= 3'd6;
        m_axi_arburst <= 2'b01;
        m_axi_arcache <= 4'b0011;
        m_axi_arprot <= 3'b000;
        reads_next++;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        automatic int id = m_axi_rid;
        if (r_wait[id].size() == 0) begin
          data_errors <= data_errors + 1;
        end else begin
          automatic master_burst_t item = r_wait[id][0];
          if (m_axi_rdata !== pattern(item.addr + 64 * r_beat[id])) data_errors <= data_errors + 1;
          if (m_axi_rresp != 0) error_responses <= error_responses + 1;
          if (m_axi_rlast != (r_beat[id] == item.len - 1)) data_errors <= data_errors + 1;
          if (r_beat[id] == item.len - 1) begin
            void'(r_wait[id].pop_front());
            r_beat[id] <= 0;
            bursts_read <= bursts_read + 1;
            reads_next--;
          end else begin
            r_beat[id] <= r_beat[id] + 1;
          end
        end
      end
      writes_out <= writes_next;
      reads_out <= reads_next;
    end
  end

endmodule
