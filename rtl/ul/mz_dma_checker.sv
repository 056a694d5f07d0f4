// Handshake, AXI burst and HARQ ordering assertions for mz_dma.
module mz_dma_checker (
    input logic clk,
    input logic rst_n,

    // READ CLIENTS
    input logic [  2:0] mz_dma_rdreq_valid_i,
    input logic [  2:0] mz_dma_rdreq_ready_o,
    input logic [191:0] mz_dma_rdreq_addr_i,
    input logic [ 47:0] mz_dma_rdreq_beats_i,
    input logic [  2:0] mz_dma_rdreq_first_i,
    input logic [ 15:0] mz_dma_rdreq_area_i,
    input logic [  2:0] mz_dma_rd_valid_o,
    input logic [  2:0] mz_dma_rd_ready_i,
    input logic [511:0] mz_dma_rd_data_o,
    input logic         mz_dma_rd_err_o,
    input logic         mz_dma_rd_last_o,

    // WRITE CLIENTS
    input logic [   3:0] mz_dma_wrreq_valid_i,
    input logic [   3:0] mz_dma_wrreq_ready_o,
    input logic [ 255:0] mz_dma_wrreq_addr_i,
    input logic [  63:0] mz_dma_wrreq_beats_i,
    input logic [  15:0] mz_dma_wrreq_id_i,
    input logic [  63:0] mz_dma_wrreq_tag_i,
    input logic [   3:0] mz_dma_wrreq_last_i,
    input logic [   3:0] mz_dma_wrreq_issued_o,
    input logic [   3:0] mz_dma_wr_valid_i,
    input logic [   3:0] mz_dma_wr_ready_o,
    input logic [2047:0] mz_dma_wr_data_i,
    input logic [ 255:0] mz_dma_wr_strb_i,
    input logic [   3:0] mz_dma_wrrsp_valid_o,
    input logic [  15:0] mz_dma_wrrsp_tag_o,
    input logic          mz_dma_wrrsp_err_o,
    input logic          mz_dma_wr_urgent_i,
    input logic [   3:0] wr_candidate,           // bursts that could go to AW in this cycle
    input logic [   3:0] wr_take,

    // HAZARD ENTRIES
    input logic        mz_dma_hz_valid_i,
    input logic        mz_dma_hz_ready_o,
    input logic [63:0] mz_dma_hz_addr_i,
    input logic [15:0] mz_dma_hz_bytes_i,
    input logic [15:0] mz_dma_hz_tag_i,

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
    input logic         m_axi_rlast,
    // READ SPLITTERS AND LAST FLAGS
    input logic [  2:0] rd_pend_valid,
    input logic [ 47:0] rd_pend_beats,
    input logic [  2:0] rd_act_valid,
    input logic [ 17:0] rd_last_count,
    input logic [  2:0] rd_last_newest
);

  localparam int RD_CLIENTS = 3;
  localparam int WR_CLIENTS = 4;
  localparam int SOFT_CLIENT = 3;
  localparam int HARQ_CLIENT = 1;
  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 16;
  localparam logic [3:0] HARQ_WRITE_ID = 4'd8;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else mz_check_pkg::fail("dma: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_rready,
        m_axi_bready,
        mz_dma_rdreq_ready_o,
        mz_dma_rd_valid_o,
        mz_dma_wrreq_ready_o,
        mz_dma_wr_ready_o,
        mz_dma_wrrsp_valid_o,
        mz_dma_hz_ready_o
      }
  ))
  else mz_check_pkg::fail("dma: a_known_controls");

  // AXI BURST FORM
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 &&
                  m_axi_araddr[5:0] == 6'd0 && m_axi_arlen < 8'd64 && {1'b0, m_axi_araddr[11:6]} + m_axi_arlen < 8'd64)
  else mz_check_pkg::fail("dma: a_ar_form");

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 &&
                  m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen < 8'd64 && {1'b0, m_axi_awaddr[11:6]} + m_axi_awlen < 8'd64)
  else mz_check_pkg::fail("dma: a_aw_form");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < 4'd3)
  else mz_check_pkg::fail("dma: a_ar_id");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid <= HARQ_WRITE_ID)
  else mz_check_pkg::fail("dma: a_aw_id");

  // AXI HANDSHAKES
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else mz_check_pkg::fail("dma: a_ar_held");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else mz_check_pkg::fail("dma: a_aw_held");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else mz_check_pkg::fail("dma: a_w_held");

  // Write staging: once a burst has started on W its beats follow back to back.
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !m_axi_wlast |=> m_axi_wvalid)
  else mz_check_pkg::fail("dma: a_w_no_gap");

  // OUTSTANDING BURSTS
  int reads_open;
  int writes_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open  <= reads_open + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      writes_open <= writes_open + int'(aw_fire) - int'(b_fire);
    end
  end

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MAX_READS)
  else mz_check_pkg::fail("dma: a_reads_bounded");

  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MAX_WRITES)
  else mz_check_pkg::fail("dma: a_writes_bounded");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> reads_open > 0 || ar_fire)
  else mz_check_pkg::fail("dma: a_r_expected");

  // W BURST LENGTHS
  // AW lengths and W burst lengths are paired in order, whichever comes first.
  int aw_lens[$];
  int w_lens[$];
  int w_beats;
  logic w_len_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beats   <= 0;
      w_len_bad <= 1'b0;
    end else begin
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

  a_w_len :
  assert property (@(posedge clk) disable iff (!rst_n) !w_len_bad)
  else mz_check_pkg::fail("dma: a_w_len");

  a_w_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) w_beats < 64)
  else mz_check_pkg::fail("dma: a_w_beats_bounded");

  // CLIENT HANDSHAKES
  genvar client;
  generate
    for (client = 0; client < RD_CLIENTS; client++) begin : g_rd
      a_rdreq_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_rdreq_valid_i[client] && !mz_dma_rdreq_ready_o[client] |=> mz_dma_rdreq_valid_i[client] &&
          $stable(
          {mz_dma_rdreq_addr_i[client*64+:64], mz_dma_rdreq_beats_i[client*16+:16], mz_dma_rdreq_first_i[client]}
      ))
      else mz_check_pkg::fail("dma: a_rdreq_held");

      a_rdreq_form :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_rdreq_valid_i[client] |-> mz_dma_rdreq_addr_i[client*64+:6] == 6'd0 &&
                                  mz_dma_rdreq_beats_i[client*16+:16] != 16'd0)
      else mz_check_pkg::fail("dma: a_rdreq_form");

      a_rd_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_rd_valid_o[client] && !mz_dma_rd_ready_i[client] |=> mz_dma_rd_valid_o[client] &&
          $stable(
          {mz_dma_rd_data_o, mz_dma_rd_err_o, mz_dma_rd_last_o}
      ))
      else mz_check_pkg::fail("dma: a_rd_held");

      // The last flag closes each request after exactly its beats.
      int req_beats[$];
      int beats_seen;
      logic last_bad;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_beats.delete();
          beats_seen <= 0;
          last_bad   <= 1'b0;
        end else begin
          last_bad <= 1'b0;
          if (mz_dma_rdreq_valid_i[client] && mz_dma_rdreq_ready_o[client]) begin
            req_beats.push_back(int'(mz_dma_rdreq_beats_i[client*16+:16]));
          end
          if (mz_dma_rd_valid_o[client] && mz_dma_rd_ready_i[client]) begin
            if (req_beats.size() == 0) begin
              last_bad <= 1'b1;
            end else if (beats_seen + 1 == req_beats[0]) begin
              last_bad <= !mz_dma_rd_last_o;
              beats_seen <= 0;
              void'(req_beats.pop_front());
            end else begin
              last_bad <= mz_dma_rd_last_o;
              beats_seen <= beats_seen + 1;
            end
          end
        end
      end

      a_rd_last :
      assert property (@(posedge clk) disable iff (!rst_n) !last_bad)
      else mz_check_pkg::fail("dma: a_rd_last");
    end

    for (client = 0; client < WR_CLIENTS; client++) begin : g_wr
      a_wrreq_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_wrreq_valid_i[client] && !mz_dma_wrreq_ready_o[client] |=> mz_dma_wrreq_valid_i[client] &&
          $stable(
          {mz_dma_wrreq_addr_i[client*64+:64], mz_dma_wrreq_beats_i[client*16+:16], mz_dma_wrreq_id_i[client*4+:4],
                   mz_dma_wrreq_tag_i[client*16+:16], mz_dma_wrreq_last_i[client]}
      ))
      else mz_check_pkg::fail("dma: a_wrreq_held");

      a_wrreq_form :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_wrreq_valid_i[client] |-> mz_dma_wrreq_addr_i[client*64+:6] == 6'd0 &&
                                  mz_dma_wrreq_beats_i[client*16+:16] != 16'd0)
      else mz_check_pkg::fail("dma: a_wrreq_form");

      a_wr_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mz_dma_wr_valid_i[client] && !mz_dma_wr_ready_o[client] |=> mz_dma_wr_valid_i[client] &&
          $stable(
          {mz_dma_wr_data_i[client*512+:512], mz_dma_wr_strb_i[client*64+:64]}
      ))
      else mz_check_pkg::fail("dma: a_wr_held");

      // Every response names a request of its client that has none yet.
      int open_tags[$];
      logic rsp_bad;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_tags.delete();
          rsp_bad <= 1'b0;
        end else begin
          rsp_bad <= 1'b0;
          if (mz_dma_wrreq_valid_i[client] && mz_dma_wrreq_ready_o[client]) begin
            open_tags.push_back(int'(mz_dma_wrreq_tag_i[client*16+:16]));
          end
          if (mz_dma_wrrsp_valid_o[client]) begin
            int found[$];
            found = open_tags.find_first_index(x) with (x == int'(mz_dma_wrrsp_tag_o));
            if (found.size() == 0) rsp_bad <= 1'b1;
            else open_tags.delete(found[0]);
          end
        end
      end

      a_wrrsp_matches :
      assert property (@(posedge clk) disable iff (!rst_n) !rsp_bad)
      else mz_check_pkg::fail("dma: a_wrrsp_matches");

      // Every issued pulse ends a request taken earlier, in order.
      int unissued;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          unissued <= 0;
        end else begin
          unissued <= unissued + int'(mz_dma_wrreq_valid_i[client] && mz_dma_wrreq_ready_o[client]) -
              int'(mz_dma_wrreq_issued_o[client]);
        end
      end

      a_issued_after_request :
      assert property (@(posedge clk) disable iff (!rst_n) mz_dma_wrreq_issued_o[client] |-> unissued > 0)
      else mz_check_pkg::fail("dma: a_issued_after_request");
    end
  endgenerate

  a_wrreq_harq_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dma_wrreq_valid_i[0] |-> mz_dma_wrreq_id_i[3:0] == HARQ_WRITE_ID)
  else mz_check_pkg::fail("dma: a_wrreq_harq_id");

  a_wrreq_queue_id :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dma_wrreq_valid_i[1] |-> mz_dma_wrreq_id_i[7:4] < 4'd8)
  else mz_check_pkg::fail("dma: a_wrreq_queue_id");

  a_wrreq_output_id :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dma_wrreq_valid_i[2] |-> mz_dma_wrreq_id_i[11:8] < 4'd8)
  else mz_check_pkg::fail("dma: a_wrreq_output_id");

  // An issued pulse follows the AW push of the request's last burst, and that burst leaves AW
  // before any burst pushed later, so a write taken after the pulse cannot overtake it.
  a_issued_in_aw :
  assert property (@(posedge clk) disable iff (!rst_n) |mz_dma_wrreq_issued_o |-> m_axi_awvalid || $past(aw_fire))
  else mz_check_pkg::fail("dma: a_issued_in_aw");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_dma_wrrsp_valid_o))
  else mz_check_pkg::fail("dma: a_one_response");

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_dma_rd_valid_o))
  else mz_check_pkg::fail("dma: a_one_reader");

  a_hz_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dma_hz_valid_i && !mz_dma_hz_ready_o |=> mz_dma_hz_valid_i && $stable(
      {mz_dma_hz_addr_i, mz_dma_hz_bytes_i, mz_dma_hz_tag_i}
  ))
  else mz_check_pkg::fail("dma: a_hz_held");

  a_rdreq_area_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dma_rdreq_valid_i[HARQ_CLIENT] && !mz_dma_rdreq_ready_o[HARQ_CLIENT] |=> $stable(
      mz_dma_rdreq_area_i
  ))
  else mz_check_pkg::fail("dma: a_rdreq_area_held");

  a_rdreq_area_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dma_rdreq_valid_i[HARQ_CLIENT] && mz_dma_rdreq_first_i[HARQ_CLIENT] |->
      mz_dma_rdreq_area_i >= mz_dma_rdreq_beats_i[HARQ_CLIENT*16+:16])
  else mz_check_pkg::fail("dma: a_rdreq_area_form");

  // HARQ ORDERING
  // A shadow of the hazard entries by serial number. A HARQ read request with mz_dma_rdreq_first_i takes a
  // snapshot of the entries that overlap its area, and the first burst of that request and of every
  // later request up to the next snapshot must find each of them closed.
  typedef struct {
    int serial;
    int tag;
    longint unsigned first;
    longint unsigned last;
  } area_t;
  typedef struct {
    int beats;
    int held[$];
  } read_t;

  area_t areas[$];
  int closing_tags[$];
  read_t reads[$];
  int block_held[$];
  int serial_next;
  int read_beats_done;
  logic order_bad;

  function automatic bit area_open(int serial);
    foreach (areas[i]) if (areas[i].serial == serial) return 1'b1;
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areas.delete();
      closing_tags.delete();
      reads.delete();
      block_held.delete();
      serial_next     <= 0;
      read_beats_done <= 0;
      order_bad       <= 1'b0;
    end else begin
      order_bad <= 1'b0;

      // burst issue against the state before this cycle
      if (ar_fire && m_axi_arid == 4'(HARQ_CLIENT) && reads.size() > 0) begin
        if (read_beats_done == 0) begin
          foreach (reads[0].held[i]) if (area_open(reads[0].held[i])) order_bad <= 1'b1;
        end
        if (read_beats_done + int'(m_axi_arlen) + 1 >= reads[0].beats) begin
          read_beats_done <= 0;
          void'(reads.pop_front());
        end else begin
          read_beats_done <= read_beats_done + int'(m_axi_arlen) + 1;
        end
      end

      // snapshot of the entries open before this cycle
      if (mz_dma_rdreq_valid_i[HARQ_CLIENT] && mz_dma_rdreq_ready_o[HARQ_CLIENT]) begin
        read_t request;
        longint unsigned first;
        longint unsigned last;
        first = mz_dma_rdreq_addr_i[HARQ_CLIENT*64+:64] >> 6;
        last = first + mz_dma_rdreq_area_i;
        request.beats = int'(mz_dma_rdreq_beats_i[HARQ_CLIENT*16+:16]);
        if (mz_dma_rdreq_first_i[HARQ_CLIENT]) begin
          block_held.delete();
          foreach (areas[i]) begin
            if (areas[i].first < last && first < areas[i].last) begin
              block_held.push_back(areas[i].serial);
            end
          end
        end
        request.held = block_held;
        reads.push_back(request);
      end

      if (mz_dma_hz_valid_i && mz_dma_hz_ready_o) begin
        area_t area;
        area.serial = serial_next;
        area.tag = int'(mz_dma_hz_tag_i);
        area.first = mz_dma_hz_addr_i >> 6;
        area.last = area.first + ((int'(mz_dma_hz_bytes_i) + 63) >> 6);
        areas.push_back(area);
        serial_next <= serial_next + 1;
      end

      if (mz_dma_wrreq_valid_i[0] && mz_dma_wrreq_ready_o[0] && mz_dma_wrreq_last_i[0]) begin
        closing_tags.push_back(int'(mz_dma_wrreq_tag_i[15:0]));
      end
      if (mz_dma_wrrsp_valid_o[0]) begin
        int found[$];
        found = closing_tags.find_first_index(x) with (x == int'(mz_dma_wrrsp_tag_o));
        if (found.size() > 0) begin
          closing_tags.delete(found[0]);
          areas = areas.find(x) with (x.tag != int'(mz_dma_wrrsp_tag_o));
        end
      end
    end
  end

  // READ LAST FLAGS
  // A client's newest last flag is clear only while its request is still being split, so every
  // flag FIFO that is not empty holds the end of a request that a client still waits for.
  for (genvar client = 0; client < 3; client++) begin : g_read_split
    a_read_pending_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_pend_valid[client] |-> rd_pend_beats[client*16+:16] != 16'd0)
    else mz_check_pkg::fail("dma: a_read_pending_nonempty");

    a_read_last_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_last_count[client*6+:6] != 6'd0 |-> rd_last_newest[client] || rd_act_valid[client])
    else mz_check_pkg::fail("dma: a_read_last_flag");
  end

  // SOFT OUTPUT PRIORITY
  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dma_wr_urgent_i && wr_candidate[SOFT_CLIENT] |-> wr_take == 4'(1 << SOFT_CLIENT))
  else mz_check_pkg::fail("dma: a_urgent_first");

  a_one_burst_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(wr_take) && (wr_take == 4'd0) == (wr_candidate == 4'd0))
  else mz_check_pkg::fail("dma: a_one_burst_taken");

  c_urgent_over_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      mz_dma_wr_urgent_i && wr_candidate[SOFT_CLIENT] && (wr_candidate & 4'b0111) != 4'd0);

  a_harq_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else mz_check_pkg::fail("dma: a_harq_read_after_write");

  // WRITE RESPONSE ERRORS
  // Every AW burst belongs to the request its client was splitting when the burst was taken, and
  // the bursts of one ID are answered in AW order. The error given with a request's response must
  // be the OR of the errors of its own bursts, whatever other requests share the ID.
  typedef struct {
    int tag;
    int beats;
    int serial;
  } write_t;
  typedef struct {
    int client;
    int tag;
    int serial;
    bit last;
  } write_burst_t;
  typedef struct {
    int tag;
    bit err;
  } write_done_t;

  write_t write_requests[WR_CLIENTS][$];
  int write_beats_issued[WR_CLIENTS];
  int take_order[$];
  write_burst_t bursts_by_id[16][$];
  bit request_err[int];
  write_done_t writes_done[WR_CLIENTS][$];
  int write_serial;
  logic werr_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (write_requests[i]) write_requests[i].delete();
      foreach (writes_done[i]) writes_done[i].delete();
      foreach (bursts_by_id[i]) bursts_by_id[i].delete();
      foreach (write_beats_issued[i]) write_beats_issued[i] <= 0;
      take_order.delete();
      request_err.delete();
      write_serial <= 0;
      werr_bad     <= 1'b0;
    end else begin
      werr_bad <= 1'b0;

      // requests and the take order of their bursts
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (mz_dma_wrreq_valid_i[c] && mz_dma_wrreq_ready_o[c]) begin
          write_t request;
          request.tag = int'(mz_dma_wrreq_tag_i[c*16+:16]);
          request.beats = int'(mz_dma_wrreq_beats_i[c*16+:16]);
          request.serial = write_serial + c;
          write_requests[c].push_back(request);
        end
        if (wr_take[c]) take_order.push_back(c);
      end
      write_serial <= write_serial + WR_CLIENTS;

      // AW bursts to requests
      if (aw_fire) begin
        if (take_order.size() == 0) begin
          werr_bad <= 1'b1;
        end else begin
          write_burst_t burst;
          int owner;
          owner = take_order.pop_front();
          if (write_requests[owner].size() == 0) begin
            werr_bad <= 1'b1;
          end else begin
            int issued;
            issued = write_beats_issued[owner] + int'(m_axi_awlen) + 1;
            burst.client = owner;
            burst.tag = write_requests[owner][0].tag;
            burst.serial = write_requests[owner][0].serial;
            burst.last = issued >= write_requests[owner][0].beats;
            bursts_by_id[m_axi_awid].push_back(burst);
            if (burst.last) begin
              void'(write_requests[owner].pop_front());
              write_beats_issued[owner] <= 0;
            end else begin
              write_beats_issued[owner] <= issued;
            end
          end
        end
      end

      // B responses folded per request
      if (b_fire) begin
        if (bursts_by_id[m_axi_bid].size() == 0) begin
          werr_bad <= 1'b1;
        end else begin
          write_burst_t burst;
          bit err;
          burst = bursts_by_id[m_axi_bid].pop_front();
          err = m_axi_bresp[1] || (request_err.exists(burst.serial) && request_err[burst.serial]);
          if (burst.last) begin
            write_done_t done;
            done.tag = burst.tag;
            done.err = err;
            writes_done[burst.client].push_back(done);
            request_err.delete(burst.serial);
          end else begin
            request_err[burst.serial] = err;
          end
        end
      end

      // responses in B order
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (mz_dma_wrrsp_valid_o[c]) begin
          if (writes_done[c].size() == 0) begin
            werr_bad <= 1'b1;
          end else begin
            write_done_t done;
            done = writes_done[c].pop_front();
            if (done.tag != int'(mz_dma_wrrsp_tag_o) || done.err != mz_dma_wrrsp_err_o) werr_bad <= 1'b1;
          end
        end
      end
    end
  end

  a_wrrsp_err_own :
  assert property (@(posedge clk) disable iff (!rst_n) !werr_bad)
  else mz_check_pkg::fail("dma: a_wrrsp_err_own");

endmodule

bind mz_dma mz_dma_checker u_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mz_dma_rdreq_valid_i(mz_dma_rdreq_valid_i),
    .mz_dma_rdreq_ready_o(mz_dma_rdreq_ready_o),
    .mz_dma_rdreq_addr_i(mz_dma_rdreq_addr_i),
    .mz_dma_rdreq_beats_i(mz_dma_rdreq_beats_i),
    .mz_dma_rdreq_first_i(mz_dma_rdreq_first_i),
    .mz_dma_rdreq_area_i(mz_dma_rdreq_area_i),
    .mz_dma_rd_valid_o(mz_dma_rd_valid_o),
    .mz_dma_rd_ready_i(mz_dma_rd_ready_i),
    .mz_dma_rd_data_o(mz_dma_rd_data_o),
    .mz_dma_rd_err_o(mz_dma_rd_err_o),
    .mz_dma_rd_last_o(mz_dma_rd_last_o),
    .mz_dma_wrreq_valid_i(mz_dma_wrreq_valid_i),
    .mz_dma_wrreq_ready_o(mz_dma_wrreq_ready_o),
    .mz_dma_wrreq_addr_i(mz_dma_wrreq_addr_i),
    .mz_dma_wrreq_beats_i(mz_dma_wrreq_beats_i),
    .mz_dma_wrreq_id_i(mz_dma_wrreq_id_i),
    .mz_dma_wrreq_tag_i(mz_dma_wrreq_tag_i),
    .mz_dma_wrreq_last_i(mz_dma_wrreq_last_i),
    .mz_dma_wrreq_issued_o(mz_dma_wrreq_issued_o),
    .mz_dma_wr_valid_i(mz_dma_wr_valid_i),
    .mz_dma_wr_ready_o(mz_dma_wr_ready_o),
    .mz_dma_wr_data_i(mz_dma_wr_data_i),
    .mz_dma_wr_strb_i(mz_dma_wr_strb_i),
    .mz_dma_wrrsp_valid_o(mz_dma_wrrsp_valid_o),
    .mz_dma_wrrsp_tag_o(mz_dma_wrrsp_tag_o),
    .mz_dma_wrrsp_err_o(mz_dma_wrrsp_err_o),
    .mz_dma_wr_urgent_i(mz_dma_wr_urgent_i),
    .wr_candidate(u_wr.candidate),
    .wr_take(u_wr.burst_take),
    .mz_dma_hz_valid_i(mz_dma_hz_valid_i),
    .mz_dma_hz_ready_o(mz_dma_hz_ready_o),
    .mz_dma_hz_addr_i(mz_dma_hz_addr_i),
    .mz_dma_hz_bytes_i(mz_dma_hz_bytes_i),
    .mz_dma_hz_tag_i(mz_dma_hz_tag_i),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .rd_pend_valid({
      u_rd.g_client[2].u_split.pend_valid_q,
      u_rd.g_client[1].u_split.pend_valid_q,
      u_rd.g_client[0].u_split.pend_valid_q
    }),
    .rd_pend_beats({
      u_rd.g_client[2].u_split.pend_beats_q,
      u_rd.g_client[1].u_split.pend_beats_q,
      u_rd.g_client[0].u_split.pend_beats_q
    }),
    .rd_act_valid({
      u_rd.g_client[2].u_split.act_valid_q, u_rd.g_client[1].u_split.act_valid_q, u_rd.g_client[0].u_split.act_valid_q
    }),
    .rd_last_count({u_rd.g_client[2].u_last.count_q, u_rd.g_client[1].u_last.count_q, u_rd.g_client[0].u_last.count_q}),
    .rd_last_newest({
      u_rd.g_client[2].u_last.g_flops.mem[u_rd.g_client[2].u_last.wr_ptr_q-5'd1],
      u_rd.g_client[1].u_last.g_flops.mem[u_rd.g_client[1].u_last.wr_ptr_q-5'd1],
      u_rd.g_client[0].u_last.g_flops.mem[u_rd.g_client[0].u_last.wr_ptr_q-5'd1]
    })
);
