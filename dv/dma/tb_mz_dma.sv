`timescale 1ns / 1ps

module tb_mz_dma;

  import mz_top_pkg::*;

  localparam int RD_CLIENTS = 3;
  localparam int WR_CLIENTS = 4;  // 0 HARQ write-back, 1 output packer, 2 encoder output, 3 soft output
  localparam int SOFT_CLIENT = 3;
  localparam real HALF_PERIOD = 1.302;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls before the first clock edge so that the DMA starts in reset
  initial #(HALF_PERIOD / 2) rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(negedge clk) cycle++;

  mz_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // CLIENT PORTS
  logic [    RD_CLIENTS-1:0] rdreq_valid;
  logic [    RD_CLIENTS-1:0] rdreq_ready;
  logic [ 64*RD_CLIENTS-1:0] rdreq_addr;
  logic [ 16*RD_CLIENTS-1:0] rdreq_beats;
  logic [    RD_CLIENTS-1:0] rdreq_first;
  logic [              15:0] rdreq_area;
  logic [    RD_CLIENTS-1:0] rd_valid;
  logic [    RD_CLIENTS-1:0] rd_ready;
  logic [             511:0] rd_data;
  logic                      rd_err;
  logic                      rd_last;
  logic [    WR_CLIENTS-1:0] wrreq_valid;
  logic [    WR_CLIENTS-1:0] wrreq_ready;
  logic [ 64*WR_CLIENTS-1:0] wrreq_addr;
  logic [ 16*WR_CLIENTS-1:0] wrreq_beats;
  logic [  4*WR_CLIENTS-1:0] wrreq_id;
  logic [ 16*WR_CLIENTS-1:0] wrreq_tag;
  logic [    WR_CLIENTS-1:0] wrreq_last;
  logic [    WR_CLIENTS-1:0] wrreq_issued;
  logic [    WR_CLIENTS-1:0] wr_valid;
  logic [    WR_CLIENTS-1:0] wr_ready;
  logic [512*WR_CLIENTS-1:0] wr_data;
  logic [ 64*WR_CLIENTS-1:0] wr_strb;
  logic [    WR_CLIENTS-1:0] wrrsp_valid;
  logic [              15:0] wrrsp_tag;
  logic                      wrrsp_err;
  logic                      wr_urgent;
  logic                      hz_valid;
  logic                      hz_ready;
  logic [              63:0] hz_addr;
  logic [              15:0] hz_bytes;
  logic [              15:0] hz_tag;
  logic                      rd_resp_err;
  logic                      wr_resp_err;
  logic                      idle;

  mz_dma u_dut (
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
      .mz_dma_wrreq_valid_i(wrreq_valid),
      .mz_dma_wrreq_ready_o(wrreq_ready),
      .mz_dma_wrreq_addr_i (wrreq_addr),
      .mz_dma_wrreq_beats_i(wrreq_beats),
      .mz_dma_wrreq_id_i   (wrreq_id),
      .mz_dma_wrreq_tag_i  (wrreq_tag),
      .mz_dma_wrreq_last_i (wrreq_last),
      .mz_dma_wrreq_issued_o(wrreq_issued),
      .mz_dma_wr_valid_i   (wr_valid),
      .mz_dma_wr_ready_o   (wr_ready),
      .mz_dma_wr_data_i    (wr_data),
      .mz_dma_wr_strb_i    (wr_strb),
      .mz_dma_wrrsp_valid_o(wrrsp_valid),
      .mz_dma_wrrsp_tag_o  (wrrsp_tag),
      .mz_dma_wrrsp_err_o  (wrrsp_err),
      .mz_dma_wr_urgent_i  (wr_urgent),
      .mz_dma_hz_valid_i   (hz_valid),
      .mz_dma_hz_ready_o   (hz_ready),
      .mz_dma_hz_addr_i    (hz_addr),
      .mz_dma_hz_bytes_i   (hz_bytes),
      .mz_dma_hz_tag_i     (hz_tag),
      .mz_dma_rd_resp_err_o(rd_resp_err),
      .mz_dma_wr_resp_err_o(wr_resp_err),
      .mz_dma_idle_o       (idle),
      .m_axi_awvalid       (axi.awvalid),
      .m_axi_awready       (axi.awready),
      .m_axi_awid          (axi.awid),
      .m_axi_awaddr        (axi.awaddr),
      .m_axi_awlen         (axi.awlen),
      .m_axi_awsize        (axi.awsize),
      .m_axi_awburst       (axi.awburst),
      .m_axi_awcache       (axi.awcache),
      .m_axi_awprot        (axi.awprot),
      .m_axi_wvalid        (axi.wvalid),
      .m_axi_wready        (axi.wready),
      .m_axi_wdata         (axi.wdata),
      .m_axi_wstrb         (axi.wstrb),
      .m_axi_wlast         (axi.wlast),
      .m_axi_bvalid        (axi.bvalid),
      .m_axi_bready        (axi.bready),
      .m_axi_bid           (axi.bid),
      .m_axi_bresp         (axi.bresp),
      .m_axi_arvalid       (axi.arvalid),
      .m_axi_arready       (axi.arready),
      .m_axi_arid          (axi.arid),
      .m_axi_araddr        (axi.araddr),
      .m_axi_arlen         (axi.arlen),
      .m_axi_arsize        (axi.arsize),
      .m_axi_arburst       (axi.arburst),
      .m_axi_arcache       (axi.arcache),
      .m_axi_arprot        (axi.arprot),
      .m_axi_rvalid        (axi.rvalid),
      .m_axi_rready        (axi.rready),
      .m_axi_rid           (axi.rid),
      .m_axi_rdata         (axi.rdata),
      .m_axi_rresp         (axi.rresp),
      .m_axi_rlast         (axi.rlast)
  );

  // MEMORY
  localparam longint unsigned READ_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned READ_BYTES = 64'h0010_0000;
  localparam longint unsigned WRITE_BASE = 64'h0000_0004_0000_0000;
  localparam longint unsigned WRITE_SPAN = 64'h0100_0000;  // per write client
  localparam longint unsigned HAZARD_BASE = 64'h0000_0006_0000_0000;

  mz_ddr ddr;
  logic [511:0] expected_lines[longint unsigned];  // write areas as they must end

  // REQUESTS
  typedef struct {
    longint unsigned addr;
    int beats;
    bit first;
    int area;  // beats of the HARQ area, client 1 only
  } read_request_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int id;
    int tag;
    bit last;
  } write_request_t;

  read_request_t rd_todo[RD_CLIENTS][$];
  longint unsigned rd_due_line[RD_CLIENTS][$];  // line of every beat still due, in order
  bit rd_due_last[RD_CLIENTS][$];
  write_request_t wr_todo[WR_CLIENTS][$];
  logic [511:0] wr_due_data[WR_CLIENTS][$];  // beats of accepted requests not yet taken
  logic [63:0] wr_due_strobe[WR_CLIENTS][$];
  int wr_released[WR_CLIENTS];  // beats of accepted requests not yet offered
  int wr_unissued[WR_CLIENTS];  // accepted requests whose last burst has not gone to AW
  int wr_held[WR_CLIENTS];  // released beats the bench keeps back
  bit tag_open[WR_CLIENTS][int];
  bit tag_failed[WR_CLIENTS][int];  // open requests with a burst the memory refused
  int line_request[longint unsigned];  // client and tag of the request that writes each line
  longint unsigned next_write[WR_CLIENTS];
  int next_tag[WR_CLIENTS];
  int ready_pct = 90;

  int read_beats_checked;
  int write_requests_answered;
  int write_requests_failed;
  int write_errors_given;
  int write_error_pulses;
  int write_requests_issued;
  int reads_out;
  int writes_out;
  int max_reads;
  int max_writes;
  longint unsigned full_read_cycles;
  longint unsigned full_write_cycles;

  function automatic int write_id(int client);
    return client == 0 ? MZ_WID_HARQ : $urandom_range(7, 0);
  endfunction

  // Lengths from one beat to past a 4 KB page, some starting near a page end
  function automatic int random_beats(int longest);
    case ($urandom_range(3, 0))
      0: return $urandom_range(4, 1);
      1: return $urandom_range(64, 5);
      default: return $urandom_range(longest, 1);
    endcase
  endfunction

  function automatic void add_read(int client, int longest);
    read_request_t request;
    request.beats = random_beats(longest);
    if (chance(25)) request.addr = READ_BASE + 4096 * $urandom_range(200, 1) - 64 * $urandom_range(8, 1);
    else request.addr = READ_BASE + 64 * $urandom_range(READ_BYTES / 64 - 1024, 0);
    request.first = client == 1 && chance(50);
    request.area = request.beats + $urandom_range(64, 0);
    rd_todo[client].push_back(request);
  endfunction

  function automatic void add_write(int client, int longest);
    int beats = random_beats(longest);
    longint unsigned addr;
    if (chance(25)) begin
      longint unsigned near_end = (next_write[client] + 4095) / 4096 * 4096 - 64 * $urandom_range(8, 1);
      if (near_end >= next_write[client]) next_write[client] = near_end;
    end
    addr = next_write[client];
    next_write[client] += 64 * beats + 64 * $urandom_range(2, 0);
    add_write_at(client, addr, beats, (client << 12) | next_tag[client], chance(50));
    next_tag[client] = (next_tag[client] + 1) % 4096;
  endfunction

  function automatic void add_write_at(int client, longint unsigned addr, int beats, int tag, bit last);
    write_request_t request;
    logic [511:0] data;
    logic [63:0] strobe;
    request.addr = addr;
    request.beats = beats;
    request.id = write_id(client);
    request.tag = tag;
    request.last = last;
    wr_todo[client].push_back(request);
    for (int b = 0; b < beats; b++) line_request[(addr >> 6) + b] = (client << 16) | tag;
    ddr.allow_write(request.addr, 64 * request.beats, $sformatf("client %0d tag %0d", client, request.tag));
    for (int b = 0; b < request.beats; b++) begin
      longint unsigned line = (request.addr >> 6) + b;
      logic [511:0] old = expected_lines.exists(line) ? expected_lines[line] : '0;
      for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
      strobe = chance(80) ? '1 : {$urandom(), $urandom()};
      for (int i = 0; i < 64; i++) if (strobe[i]) old[8*i+:8] = data[8*i+:8];
      expected_lines[line] = old;
      wr_due_data[client].push_back(data);
      wr_due_strobe[client].push_back(strobe);
    end
  endfunction

  // A line a client wrote must read back as written
  function automatic logic [511:0] expected_line(longint unsigned line);
    if (expected_lines.exists(line)) return expected_lines[line];
    return ddr.lines.exists(line) ? ddr.lines[line] : '0;
  endfunction

  function automatic int requests_left();
    int count = 0;
    foreach (rd_todo[c]) count += rd_todo[c].size() + rd_due_line[c].size();
    foreach (wr_todo[c]) count += wr_todo[c].size() + tag_open[c].num() + wr_unissued[c];
    return count;
  endfunction

  // CLIENTS
  // Requests and write beats are offered in order, the beats of a write once its request is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      rdreq_valid <= '0;
      wrreq_valid <= '0;
      wr_valid <= '0;
      rd_ready <= '0;
    end else begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rdreq_valid[c] && rdreq_ready[c]) begin
          automatic read_request_t request = rd_todo[c].pop_front();
          for (int b = 0; b < request.beats; b++) begin
            rd_due_line[c].push_back((request.addr >> 6) + b);
            rd_due_last[c].push_back(b == request.beats - 1);
          end
        end
        if (rd_valid[c] && rd_ready[c]) begin
          if (rd_due_line[c].size() == 0) begin
            fail($sformatf("read client %0d: beat with no request due", c));
          end else begin
            automatic longint unsigned line = rd_due_line[c].pop_front();
            automatic bit last = rd_due_last[c].pop_front();
            check(rd_data === expected_line(line), $sformatf(
                  "read client %0d line %h: data differs from memory", c, line << 6));
            check(rd_last === last, $sformatf("read client %0d line %h: last %b, expected %b", c,
                                              line << 6, rd_last, last));
            check(rd_err === 1'b0, $sformatf("read client %0d line %h: error flag", c, line << 6));
            read_beats_checked++;
          end
        end
        rdreq_valid[c] <= rd_todo[c].size() != 0;
        if (rd_todo[c].size() != 0) begin
          rdreq_addr[64*c+:64] <= rd_todo[c][0].addr;
          rdreq_beats[16*c+:16] <= 16'(rd_todo[c][0].beats);
          rdreq_first[c] <= rd_todo[c][0].first;
          if (c == 1) rdreq_area <= 16'(rd_todo[c][0].area);
        end
        rd_ready[c] <= chance(ready_pct);
      end

      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wrreq_valid[c] && wrreq_ready[c]) begin
          automatic write_request_t request = wr_todo[c].pop_front();
          tag_open[c][request.tag] = 1;
          wr_released[c] += request.beats;
          wr_unissued[c]++;
        end
        if (wrreq_issued[c] === 1'b1) begin
          check(wr_unissued[c] > 0, $sformatf("write client %0d: issued pulse with no request taken", c));
          wr_unissued[c]--;
          write_requests_issued++;
        end
        if (wr_valid[c] && wr_ready[c]) begin
          wr_released[c]--;
          void'(wr_due_data[c].pop_front());
          void'(wr_due_strobe[c].pop_front());
        end
        if (wrrsp_valid[c]) begin
          automatic bit failed = tag_failed[c].exists(int'(wrrsp_tag));
          check(tag_open[c].exists(int'(wrrsp_tag)), $sformatf(
                "write client %0d: response with tag %h, which is not open", c, wrrsp_tag));
          check(wrrsp_err === failed, $sformatf(
                "write client %0d tag %h: error flag %b, but the memory refused %s of its bursts", c,
                wrrsp_tag, wrrsp_err, failed ? "one" : "none"));
          if (tag_open[c].exists(int'(wrrsp_tag))) tag_open[c].delete(int'(wrrsp_tag));
          if (failed) tag_failed[c].delete(int'(wrrsp_tag));
          write_requests_answered++;
          if (failed) write_requests_failed++;
        end
        wrreq_valid[c] <= wr_todo[c].size() != 0;
        if (wr_todo[c].size() != 0) begin
          wrreq_addr[64*c+:64] <= wr_todo[c][0].addr;
          wrreq_beats[16*c+:16] <= 16'(wr_todo[c][0].beats);
          wrreq_id[4*c+:4] <= 4'(wr_todo[c][0].id);
          wrreq_tag[16*c+:16] <= 16'(wr_todo[c][0].tag);
          wrreq_last[c] <= wr_todo[c][0].last;
        end
        if (wr_valid[c] && !wr_ready[c] ||
            wr_released[c] - wr_held[c] > (wr_valid[c] ? 1 : 0) && chance(ready_pct)) begin
          wr_valid[c] <= 1'b1;
          wr_data[512*c+:512] <= wr_due_data[c][0];
          wr_strb[64*c+:64] <= wr_due_strobe[c][0];
        end else begin
          wr_valid[c] <= 1'b0;
        end
      end
      check(rd_resp_err !== 1'b1, "read response error flag with no error response");
      check(wr_resp_err !== 1'b1 || write_error_pulses < write_errors_given,
            "write response error flag with no error response");
      if (wr_resp_err === 1'b1) write_error_pulses++;
    end
  end

  // SOFT OUTPUT URGENCY
  // The urgent level changes every 64 cycles and is high a quarter of the time. The DMA checker
  // asserts that client 3 wins every urgent cycle in which it has a burst ready.
  int urgent_takes;
  int urgent_passes;  // urgent bursts taken while another client also had one ready

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_urgent <= 1'b0;
    end else begin
      if (cycle % 64 == 0) wr_urgent <= $urandom_range(3, 0) == 0;
      if (wr_urgent && u_dut.u_wr.burst_take[SOFT_CLIENT]) begin
        urgent_takes++;
        if ((u_dut.u_wr.candidate & ~(1 << SOFT_CLIENT)) != 0) urgent_passes++;
      end
    end
  end

  // HAZARD ENTRIES
  // No read of client 1 in the area given with a first read may reach AR before every entry that
  // was open at that first read and overlaps the area has closed.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int tag;
    longint unsigned opened;
    longint unsigned closed;  // 0 while open
  } entry_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;  // end of the area
    longint unsigned own_hi;  // end of the first read itself
    longint unsigned requested;
    bit counted;
  } first_read_t;

  entry_t entries[$];
  first_read_t first_reads[$];
  int hazard_held;
  int hazard_partial;
  int hazard_two;
  int hazard_early;
  int hazard_beyond;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hz_valid === 1'b1 && hz_ready === 1'b1) begin
        entry_t entry;
        entry.lo = hz_addr;
        entry.hi = hz_addr + hz_bytes;
        entry.tag = hz_tag;
        entry.opened = cycle;
        entry.closed = 0;
        entries.push_back(entry);
        note($sformatf("entry %h to %h opened", entry.lo, entry.hi));
      end
      if (wrrsp_valid[0] === 1'b1)
        foreach (entries[i]) if (entries[i].closed == 0 && entries[i].tag == int'(wrrsp_tag)) begin
          entries[i].closed = cycle;
          note($sformatf("entry %h to %h closed", entries[i].lo, entries[i].hi));
        end
      if (rdreq_valid[1] && rdreq_ready[1] && rdreq_first[1]) begin
        first_read_t request;
        request.lo = rdreq_addr[127:64];
        request.hi = request.lo + 64 * longint'(rdreq_area);
        request.own_hi = request.lo + 64 * longint'(rdreq_beats[31:16]);
        request.requested = cycle;
        request.counted = 0;
        first_reads.push_back(request);
        if (request.lo >= HAZARD_BASE) note($sformatf("first read %h to %h taken", request.lo, request.hi));
      end
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.arid == MZ_RID_HARQ) begin
        automatic longint unsigned lo = axi.araddr;
        automatic int owner = -1;
        foreach (first_reads[i]) if (lo >= first_reads[i].lo && lo < first_reads[i].hi) owner = i;
        if (owner >= 0) begin
          automatic first_read_t request = first_reads[owner];
          automatic int open_count = 0;
          automatic bit partial = 0;
          automatic bit beyond = 1;
          foreach (entries[i]) begin
            automatic entry_t entry = entries[i];
            if (!(entry.lo < request.hi && request.lo < entry.hi)) continue;
            if (entry.opened > request.requested || entry.closed != 0 && entry.closed <= request.requested)
              continue;
            open_count++;
            if (entry.lo < request.lo || entry.hi > request.hi) partial = 1;
            if (entry.lo < request.own_hi) beyond = 0;
            if (entry.closed == 0) begin
              hazard_early++;
              fail($sformatf("read at %h issued while the entry %h to %h, open at its request, is open", lo,
                             entry.lo, entry.hi));
            end
          end
          if (!request.counted && open_count != 0) begin
            hazard_held++;
            if (partial) hazard_partial++;
            if (open_count >= 2) hazard_two++;
            if (beyond) hazard_beyond++;
          end
          first_reads[owner].counted = 1;
        end
      end
    end
  end

  // An entry leaves hz_valid high for the next one, which is given in the same time step, and the
  // caller lowers it after the last. Lowering it here would make two writes in one time step with
  // the next call's, and Verilator keeps the first of those once the calls sit in a loop.
  task automatic open_entry(longint unsigned addr, int bytes, int tag);
    hz_valid <= 1'b1;
    hz_addr <= addr;
    hz_bytes <= 16'(bytes);
    hz_tag <= 16'(tag);
    do @(posedge clk); while (!(hz_valid === 1'b1 && hz_ready === 1'b1));
  endtask

  function automatic void add_block_read(longint unsigned addr, int beats, int area);
    read_request_t request;
    request.addr = addr;
    request.beats = beats;
    request.first = 1;
    request.area = area;
    rd_todo[1].push_back(request);
  endfunction

  function automatic void add_first_read(longint unsigned addr, int beats);
    add_block_read(addr, beats, beats);
  endfunction

  function automatic void add_later_read(longint unsigned addr, int beats);
    read_request_t request;
    request.addr = addr;
    request.beats = beats;
    request.first = 0;
    request.area = 0;
    rd_todo[1].push_back(request);
  endfunction

  // Write-backs with held responses, and first reads onto one area, across two areas, beside one
  // and onto one that only the later half of the read's area overlaps
  task automatic run_hazard_phase();
    int bytes = 2048;
    longint unsigned same = HAZARD_BASE;
    longint unsigned pair = HAZARD_BASE + 16384;
    longint unsigned beside = HAZARD_BASE + 32768;
    longint unsigned far = HAZARD_BASE + 49152;
    ddr.rd_lat_min = 2;
    ddr.rd_lat_max = 20;
    ddr.wr_lat_min = 2;
    ddr.wr_lat_max = 20;
    ddr.b_min_ids = 16'h0100;
    ddr.b_min_latency = 800;
    ddr.allow_read(HAZARD_BASE, 65536, "hazard areas");

    open_entry(same, bytes, 'hF000);
    add_write_at(0, same, bytes / 64, 'hF000, 1);
    add_first_read(same, bytes / 64);

    open_entry(pair, bytes, 'hF001);
    add_write_at(0, pair, bytes / 64, 'hF001, 1);
    open_entry(pair + bytes, bytes, 'hF002);
    add_write_at(0, pair + bytes, bytes / 64, 'hF002, 1);
    add_first_read(pair + bytes / 2, bytes / 64);

    open_entry(beside, bytes, 'hF003);
    add_write_at(0, beside, bytes / 64, 'hF003, 1);
    add_first_read(beside + bytes, 4);

    open_entry(far + bytes, bytes, 'hF004);
    hz_valid <= 1'b0;
    add_write_at(0, far + bytes, bytes / 64, 'hF004, 1);
    add_block_read(far, bytes / 64, 2 * bytes / 64);
    add_later_read(far + bytes, bytes / 64);
    wait_drained("hazard", 100000);
    ddr.b_min_latency = 0;

    $display("HAZARD: %0d entries, %0d first reads held behind an open entry, %0d against part of one, %0d against two, %0d beyond the first read, %0d bursts issued early",
             entries.size(), hazard_held, hazard_partial, hazard_two, hazard_beyond, hazard_early);
    check(hazard_held == 3 && hazard_partial == 1 && hazard_two == 1 && hazard_beyond == 1, $sformatf(
          "%0d first reads held, %0d against part of an entry, %0d against two and %0d beyond the first read, expected 3, 1, 1 and 1",
          hazard_held, hazard_partial, hazard_two, hazard_beyond));
    check(hazard_early == 0, $sformatf("%0d reads issued before an entry open at their request closed",
                                       hazard_early));
  endtask

  // PORT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) reads_out++;
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1) reads_out--;
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) writes_out++;
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) writes_out--;
      if (reads_out > max_reads) max_reads = reads_out;
      if (writes_out > max_writes) max_writes = writes_out;
      if (reads_out == MZ_MAX_RD_OUTSTANDING) full_read_cycles++;
      if (writes_out == MZ_MAX_WR_OUTSTANDING) full_write_cycles++;
      if (reads_out > MZ_MAX_RD_OUTSTANDING)
        fail($sformatf("%0d read bursts outstanding at the port", reads_out));
      if (writes_out > MZ_MAX_WR_OUTSTANDING)
        fail($sformatf("%0d write bursts outstanding at the port", writes_out));
    end
  end

  // SPLIT REQUEST WRITE SLAVE
  // Takes the place of the memory model in the split error test. Every burst is answered in AW order
  // 1 to 4 cycles after its last beat, with DECERR if it starts at an address in refused_bursts. The
  // response given to each burst is charged to the request that writes its first line.
  bit own_slave;
  bit refused_bursts[longint unsigned];
  longint unsigned aw_addrs[$];
  int aw_ids[$];
  longint unsigned b_due[$];  // cycle from which each burst with all its beats may be answered
  int b_next;
  bit b_busy;

  always @(posedge clk) begin
    if (own_slave && rst_n) begin
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        aw_addrs.push_back(axi.awaddr);
        aw_ids.push_back(int'(axi.awid));
      end
      if (axi.wvalid === 1'b1 && axi.wready === 1'b1 && axi.wlast === 1'b1) begin
        b_due.push_back(cycle + $urandom_range(4, 1));
      end
      if (b_busy && axi.bready === 1'b1) begin
        b_busy = 1'b0;
        b_next++;
      end
      if (!b_busy && b_next < aw_addrs.size() && b_next < b_due.size() && cycle >= b_due[b_next]) begin
        automatic longint unsigned addr = aw_addrs[b_next];
        automatic bit refused = refused_bursts.exists(addr);
        b_busy = 1'b1;
        axi.bid <= 4'(aw_ids[b_next]);
        axi.bresp <= refused ? 2'b11 : 2'b00;
        if (refused) begin
          automatic int owner = line_request[addr >> 6];
          tag_failed[owner >> 16][owner & 'hFFFF] = 1'b1;
          write_errors_given++;
        end
      end
      axi.bvalid  <= b_busy;
      axi.awready <= 1'b1;
      axi.wready  <= 1'b1;
    end
  end

  // PHASES
  task automatic wait_drained(string phase, int limit);
    int waited = 0;
    while ((requests_left() != 0 || ddr.outstanding() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(requests_left() == 0, $sformatf("%s: %0d requests not finished after %0d cycles", phase,
                                          requests_left(), limit));
    check(ddr.outstanding() == 0, $sformatf("%s: %0d bursts still at the memory", phase,
                                            ddr.outstanding()));
    $display("%s: done in cycle %0d, at most %0d reads and %0d writes outstanding so far", phase,
             cycle, max_reads, max_writes);
  endtask

  task automatic run_phase(string phase, int rd_min, int rd_max, int wr_min, int wr_max,
                           int requests, int longest);
    ddr.rd_lat_min = rd_min;
    ddr.rd_lat_max = rd_max;
    ddr.wr_lat_min = wr_min;
    ddr.wr_lat_max = wr_max;
    for (int n = 0; n < requests; n++) begin
      for (int c = 0; c < RD_CLIENTS; c++) add_read(c, longest);
      for (int c = 0; c < WR_CLIENTS; c++) add_write(c, longest);
    end
    wait_drained(phase, 400000);
  endtask

  task automatic wait_bursts(int count, int limit);
    int waited = 0;
    while (aw_addrs.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Two clients on one ID. The output packer's request crosses a 4 KB page and goes out as two
  // bursts, and its second half is held back until the rate matcher's one-beat request has gone to
  // AW, so that the rate matcher's burst lies between them. The memory refuses the first burst.
  task automatic run_split_error();
    localparam int ID = 3;
    longint unsigned split_addr = WRITE_BASE + WRITE_SPAN + 4096 - 128;
    longint unsigned single_addr = WRITE_BASE + 2 * WRITE_SPAN;
    int waited = 0;
    bit order_ok;

    refused_bursts[split_addr] = 1'b1;
    wr_held[1] = 2;
    add_write_at(1, split_addr, 4, 'h1001, 0);
    wr_todo[1][0].id = ID;
    wait_bursts(1, 1000);
    add_write_at(2, single_addr, 1, 'h2001, 0);
    wr_todo[2][0].id = ID;
    wait_bursts(2, 1000);
    wr_held[1] = 0;
    while ((requests_left() != 0 || b_next < aw_addrs.size() || b_busy) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end

    order_ok = aw_addrs.size() == 3 && aw_addrs[0] == split_addr && aw_addrs[1] == single_addr &&
        aw_addrs[2] == split_addr + 128;
    foreach (aw_ids[i]) order_ok &= aw_ids[i] == ID;
    check(order_ok, $sformatf("%0d bursts, expected the split request's halves on ID %0d with the single one between them",
                              aw_addrs.size(), ID));
    check(requests_left() == 0, $sformatf("split error: %0d requests not finished", requests_left()));
    $display("split error: %0d bursts, %0d refused, %0d requests answered, %0d of them with an error",
             aw_addrs.size(), write_errors_given, write_requests_answered, write_requests_failed);
    check(write_errors_given == 1 && write_requests_answered == 2 && write_requests_failed == 1,
          "expected one refused burst and two responses, one of them with an error");
    check(write_error_pulses == write_errors_given, $sformatf(
          "%0d response error pulses for %0d refused bursts", write_error_pulses, write_errors_given));
  endtask

  // END OF TEST
  function automatic void compare_writes();
    int mismatches = 0;
    int compared = 0;
    foreach (expected_lines[line]) begin
      logic [511:0] seen = ddr.lines.exists(line) ? ddr.lines[line] : '0;
      compared++;
      if (seen !== expected_lines[line]) begin
        if (mismatches < 8) fail($sformatf("written line %h differs from the requests", line << 6));
        mismatches++;
      end
    end
    check_count += compared;
    $display("compared: %0d written lines (%0d bytes) against the requests, %0d differ", compared,
             64 * compared, mismatches);
  endfunction

  initial begin
    automatic int requests = 60;
    automatic string test_name = $test$plusargs("SPLIT_ERROR") ? "dma_split_error" : "dma_outstanding";
    void'($value$plusargs("REQUESTS=%d", requests));
    ddr = new(axi);
    ddr.drive_idle();
    ddr.allow_read(READ_BASE, READ_BYTES, "read area");
    for (longint unsigned line = READ_BASE >> 6; line < (READ_BASE + READ_BYTES) >> 6; line++)
      ddr.lines[line] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                         $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                         $urandom(), $urandom()};
    for (int c = 0; c < WR_CLIENTS; c++) begin
      next_write[c] = WRITE_BASE + c * WRITE_SPAN;
      next_tag[c] = 0;
      wr_released[c] = 0;
      wr_unissued[c] = 0;
      wr_held[c] = 0;
    end
    rdreq_valid = '0;
    rdreq_addr = '0;
    rdreq_beats = '0;
    rdreq_first = '0;
    rdreq_area = '0;
    rd_ready = '0;
    wrreq_valid = '0;
    wrreq_addr = '0;
    wrreq_beats = '0;
    wrreq_id = '0;
    wrreq_tag = '0;
    wrreq_last = '0;
    wr_valid = '0;
    wr_data = '0;
    wr_strb = '0;
    hz_valid = 1'b0;
    hz_addr = '0;
    hz_bytes = '0;
    hz_tag = '0;
    own_slave = test_name == "dma_split_error";
    if (!own_slave) begin
      fork
        ddr.run();
      join_none
    end
    $display("test %s: %0d read clients, %0d write clients", test_name, RD_CLIENTS, WR_CLIENTS);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(idle === 1'b1, "DMA not idle after reset");

    if (own_slave) begin
      run_split_error();
      repeat (20) @(posedge clk);
      check(idle === 1'b1, "DMA not idle with nothing outstanding");
      if (error_count == 0 && mz_check_pkg::failures == 0) $display("PASS %s", test_name);
      else $error("FAIL %s: %0d errors, %0d failed assertions", test_name, error_count, mz_check_pkg::failures);
      $finish;
    end

    // Long latency with responses in any ID order, so that both limits are reached
    run_phase("saturate", 600, 1500, 600, 1500, requests, 96);

    // Short random latency, long requests
    ddr.ar_ready_pct = 60;
    ddr.aw_ready_pct = 60;
    ddr.w_ready_pct = 70;
    run_phase("random", 2, 80, 2, 60, requests / 2, 300);
    run_hazard_phase();
    repeat (20) @(posedge clk);
    check(idle === 1'b1, "DMA not idle with nothing outstanding");

    compare_writes();
    $display("DMA: at most %0d reads and %0d writes outstanding at the port (limits %0d and %0d), %0d and %0d cycles at the limits",
             max_reads, max_writes, MZ_MAX_RD_OUTSTANDING, MZ_MAX_WR_OUTSTANDING, full_read_cycles,
             full_write_cycles);
    $display("DMA: %0d soft-output bursts taken while urgent, %0d of them ahead of another client",
             urgent_takes, urgent_passes);
    check(urgent_passes > 0, "no urgent soft-output burst went ahead of another client");
    $display("DMA: %0d read beats checked, %0d write requests issued and %0d answered, memory saw %0d read and %0d write bursts",
             read_beats_checked, write_requests_issued, write_requests_answered, ddr.rd_bursts,
             ddr.wr_bursts);
    check(write_requests_issued == write_requests_answered, $sformatf(
          "%0d write requests issued, %0d answered", write_requests_issued, write_requests_answered));
    check(max_reads == MZ_MAX_RD_OUTSTANDING, $sformatf("at most %0d reads outstanding, %0d expected",
                                                        max_reads, MZ_MAX_RD_OUTSTANDING));
    check(max_writes == MZ_MAX_WR_OUTSTANDING, $sformatf("at most %0d writes outstanding, %0d expected",
                                                         max_writes, MZ_MAX_WR_OUTSTANDING));
    check(max_reads == ddr.max_reads_out && max_writes == ddr.max_writes_out,
          "the port monitor and the memory model disagree on the outstanding counts");
    check(read_beats_checked > 0 && write_requests_answered > 0, "nothing was transferred");
    if (error_count == 0 && mz_check_pkg::failures == 0) $display("PASS dma_outstanding");
    else $error("FAIL dma_outstanding: %0d errors, %0d failed assertions", error_count, mz_check_pkg::failures);
    $finish;
  end

  // WATCHDOG
  initial begin
    wait (cycle >= 1_500_000);
    fail("watchdog: still running after 1,500,000 cycles");
    $finish;
  end

endmodule
