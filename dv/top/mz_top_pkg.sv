package mz_top_pkg;

  `include "mz_defs.vh"

  // MODEL
  import "DPI-C" function int mz_bg_load(input string path);
  import "DPI-C" function int mz_dpi_job_reset();
  import "DPI-C" function int mz_dpi_job_params(
    input int llr_w,
    input int harq_w,
    input int lanes,
    input int encoder_present
  );
  import "DPI-C" function int mz_dpi_job_set_desc(input int i, input int word);
  import "DPI-C" function int mz_dpi_job_set_ring(input int queue_number, input int sq_index);
  import "DPI-C" function int mz_dpi_job_set_tag_in_use(input int flag);
  import "DPI-C" function int mz_dpi_job_push_llr(input int r, input int value);
  import "DPI-C" function int mz_dpi_job_set_stored(input int offset, input int value);
  import "DPI-C" function int mz_dpi_job_set_harq_rd_err(input int r);
  import "DPI-C" function int mz_dpi_job_set_harq_wr_err(input int r);
  import "DPI-C" function int mz_dpi_job_set_data_wr_err();
  import "DPI-C" function int mz_dpi_job_run();
  import "DPI-C" function int mz_dpi_job_desc_err();
  import "DPI-C" function int mz_dpi_job_out_len();
  import "DPI-C" function int mz_dpi_job_out_byte(input int i);
  import "DPI-C" function int mz_dpi_job_num_cbs();
  import "DPI-C" function int mz_dpi_job_cbs_word(input int r, input int w);
  import "DPI-C" function int mz_dpi_job_harq_len();
  import "DPI-C" function int mz_dpi_job_harq_byte(input int i);
  import "DPI-C" function int mz_dpi_job_cpl_word(input int w);
  import "DPI-C" function int mz_dpi_job_soft_len();
  import "DPI-C" function int mz_dpi_job_soft_byte(input int i);
  import "DPI-C" function int mz_dpi_job_set_ctx(input int i, input int word);
  import "DPI-C" function int mz_dpi_job_set_ctx_rd_err();
  import "DPI-C" function int mz_dpi_job_set_abort();
  import "DPI-C" function int mz_dpi_job_scheduled(input int r);
  import "DPI-C" function int mz_dpi_job_out_written(input int i);
  import "DPI-C" function int mz_dpi_job_ctx_read();
  import "DPI-C" function int mz_dpi_job_ctx_written();
  import "DPI-C" function int mz_dpi_job_ctx_word(input int w);
  import "DPI-C" function int mz_dpi_cbg_group_of(input int c, input int n, input int r);
  import "DPI-C" function int mz_dpi_enc_reset();
  import "DPI-C" function int mz_dpi_enc_set_desc(input int i, input int word);
  import "DPI-C" function int mz_dpi_enc_set_ring(input int queue_number, input int sq_index);
  import "DPI-C" function int mz_dpi_enc_set_tb(input int offset, input int value);
  import "DPI-C" function int mz_dpi_enc_set_in_rd_err();
  import "DPI-C" function int mz_dpi_enc_set_data_wr_err();
  import "DPI-C" function int mz_dpi_enc_run();
  import "DPI-C" function int mz_dpi_enc_desc_err();
  import "DPI-C" function int mz_dpi_enc_g();
  import "DPI-C" function int mz_dpi_enc_out_len();
  import "DPI-C" function int mz_dpi_enc_out_byte(input int i);
  import "DPI-C" function int mz_dpi_enc_cover_cols();
  import "DPI-C" function int mz_dpi_enc_cpl_word(input int w);
  import "DPI-C" function int mz_dpi_segment(input int tbs, input int bg, input int field);
  import "DPI-C" function int mz_dpi_cbg_group(input int c, input int n, input int r);
  import "DPI-C" function int mz_dpi_chan_reset();
  import "DPI-C" function int mz_dpi_chan_push(input int bit_value);
  import "DPI-C" function int mz_dpi_chan_run(
    input int qm,
    input int snr_centi_db,
    input int amplitude,
    input int seed
  );
  import "DPI-C" function int mz_dpi_chan_llr(input int i);

  // RESULTS
  int unsigned error_count;
  int unsigned check_count;
  longint unsigned cycle;

  bit failures_expected;  // a bench that provokes failures on purpose counts them without $error

  function automatic void fail(input string message);
    error_count++;
    if (failures_expected) $display("cycle %0d: provoked failure: %s", cycle, message);
    else $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit ok, input string message);
    check_count++;
    if (!ok) fail(message);
  endfunction

  // Counts a check and gives its result, so that a message is formatted only for a failure
  function automatic bit passed(input bit ok);
    check_count++;
    return ok;
  endfunction

  function automatic void note(input string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // MEMORY RANGES
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    string name;
  } region_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit write;
    int remaining;  // bursts still to fail, -1 for every one
    int hits;
    string name;
  } injection_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int id;
    int beat;
    longint unsigned ready_at;
    longint unsigned order;
    bit error;
  } burst_t;

  // SOFT OUTPUT AT THE WRITE PORT
  // Every code block of a SOFT_EN job is entered with its E_r bytes and its CB status slot. The write
  // beats are taken in AW order. A beat may strobe the soft bytes of one block only, and a block's
  // status record must find all of its soft bytes strobed before it.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned record;
    int q;
    string name;
    int bytes_seen;
    bit record_seen;
    longint unsigned record_cycle;
  } soft_block_t;

  class mz_soft_map;
    static soft_block_t blocks[$];
    static int soft_lines[longint unsigned][$];  // block keys by 64-byte line
    static int record_lines[longint unsigned][$];
    static bit strobed_bytes[longint unsigned];
    static int unsigned beats_checked;
    static int unsigned records_checked;
    static int unsigned late_writes;
    static int unsigned shared_bytes;

    // Key of the new block. Lines of an earlier block at the same place are taken over.
    static function int add(longint unsigned lo, longint unsigned hi, longint unsigned record, int q,
                            string name);
      soft_block_t block;
      int key = blocks.size();
      block.lo = lo;
      block.hi = hi;
      block.record = record;
      block.q = q;
      block.name = name;
      block.bytes_seen = 0;
      block.record_seen = 0;
      blocks.push_back(block);
      for (longint unsigned line = lo >> 6; line <= (hi - 1) >> 6; line++) begin
        if (soft_lines.exists(line))
          for (int i = soft_lines[line].size() - 1; i >= 0; i--)
            if (blocks[soft_lines[line][i]].lo < hi && blocks[soft_lines[line][i]].hi > lo)
              soft_lines[line].delete(i);
        soft_lines[line].push_back(key);
      end
      for (longint unsigned addr = lo; addr < hi; addr++)
        if (strobed_bytes.exists(addr)) strobed_bytes.delete(addr);
      if (record_lines.exists(record >> 6))
        for (int i = record_lines[record>>6].size() - 1; i >= 0; i--)
          if (blocks[record_lines[record>>6][i]].record == record) record_lines[record>>6].delete(i);
      record_lines[record>>6].push_back(key);
      return key;
    endfunction

    static function bit record_written(int key);
      return key >= 0 && key < blocks.size() && blocks[key].record_seen;
    endfunction

    static function void note_beat(longint unsigned addr, logic [63:0] strobe, int id);
      longint unsigned line = addr >> 6;
      if (soft_lines.exists(line)) begin
        int first_key = -1;
        for (int i = 0; i < soft_lines[line].size(); i++) begin
          int key = soft_lines[line][i];
          int strobed = 0;
          for (int b = 0; b < 64; b++) begin
            longint unsigned byte_addr = addr + b;
            if (!strobe[b] || byte_addr < blocks[key].lo || byte_addr >= blocks[key].hi) continue;
            strobed++;
            if (!strobed_bytes.exists(byte_addr)) begin
              strobed_bytes[byte_addr] = 1;
              blocks[key].bytes_seen++;
            end
          end
          if (strobed == 0) continue;
          beats_checked++;
          if (first_key >= 0 && shared_bytes++ < 8)
            fail($sformatf("one write beat at %h strobes soft bytes of %s and of %s", addr,
                           blocks[first_key].name, blocks[key].name));
          if (first_key < 0) first_key = key;
          if (!passed(id == blocks[key].q))
            fail($sformatf("soft write of %s with ID %0d", blocks[key].name, id));
          if (!passed(!blocks[key].record_seen)) begin
            late_writes++;
            fail($sformatf("soft write of %s at %h after its CB status record (cycle %0d)",
                           blocks[key].name, addr, blocks[key].record_cycle));
          end
        end
      end
      if (record_lines.exists(line)) begin
        for (int i = 0; i < record_lines[line].size(); i++) begin
          int key = record_lines[line][i];
          int offset = int'(blocks[key].record - addr);
          if (strobe[offset+:16] == 0) continue;
          records_checked++;
          if (!passed(id == blocks[key].q))
            fail($sformatf("CB status record of %s with ID %0d", blocks[key].name, id));
          if (!passed(blocks[key].bytes_seen == int'(blocks[key].hi - blocks[key].lo)))
            fail($sformatf("CB status record of %s issued with %0d of its %0d soft bytes written",
                           blocks[key].name, blocks[key].bytes_seen, blocks[key].hi - blocks[key].lo));
          blocks[key].record_seen = 1;
          blocks[key].record_cycle = cycle;
        end
      end
    endfunction
  endclass

  // DDR SLAVE
  class mz_ddr;
    virtual mz_axi_if vif;
    logic [511:0] lines[longint unsigned];
    bit refused_lines[longint unsigned];
    longint unsigned granule_written[longint unsigned];  // first write cycle of each 16 bytes
    int harq_line_writes[longint unsigned];  // write-back beats of each 64-byte line
    longint unsigned harq_line_cycle[longint unsigned];  // and the cycle of the last one
    region_t write_regions[$];
    region_t read_regions[$];
    region_t kept_regions[$];  // bytes a live job must not write, whatever the buffers around them
    longint unsigned line_last_write[longint unsigned];  // cycle of the last write beat of each line
    int line_last_id[longint unsigned];  // and its ID
    injection_t injections[$];

    int rd_lat_min = 8;
    int rd_lat_max = 90;
    int wr_lat_min = 4;
    int wr_lat_max = 60;
    bit fixed_latency = 0;
    int fixed_rd_lat = 150;
    int fixed_wr_lat = 150;
    int ar_ready_pct = 80;
    int aw_ready_pct = 80;
    int w_ready_pct = 85;
    int r_valid_pct = 85;
    int b_valid_pct = 80;
    bit interleave = 1;
    bit reorder = 1;
    int b_min_latency = 0;  // write responses of b_min_ids wait at least this long after WLAST
    bit [15:0] b_min_ids = 16'hFFFF;
    logic [1:0] wr_error_resp = 2'b10;  // SLVERR, or DECERR
    longint unsigned ar_held_until;  // ARREADY stays low before this cycle
    region_t b_held[$];  // write responses into these ranges wait for release_responses

    burst_t rq[16][$];
    burst_t wq[$];
    logic [511:0] w_early_data[$];
    logic [63:0] w_early_strobe[$];
    logic w_early_last[$];
    burst_t bq[16][$];
    int reads_out;
    int writes_out;
    int r_current;
    longint unsigned order;

    bit r_valid;
    int r_id;
    bit b_valid;
    int b_id;

    int rd_bursts;
    int wr_bursts;
    int rd_error_bursts;
    int wr_error_bursts;
    int max_reads_out;
    int max_writes_out;
    longint unsigned last_b_cycle[16];
    longint unsigned last_b_addr[16];
    longint unsigned first_ar_cycle[16];
    longint unsigned first_aw_cycle[16];

    function new(virtual mz_axi_if vif);
      this.vif = vif;
      r_current = -1;
      void'($value$plusargs("DDR_B_MIN=%d", b_min_latency));
    endfunction

    // Backdoor
    function void write_byte(longint unsigned addr, byte value);
      longint unsigned line = addr >> 6;
      logic [511:0] data = lines.exists(line) ? lines[line] : '0;
      data[8*addr[5:0]+:8] = value;
      lines[line] = data;
    endfunction

    function byte read_byte(longint unsigned addr);
      longint unsigned line = addr >> 6;
      logic [511:0] data = lines.exists(line) ? lines[line] : '0;
      return data[8*addr[5:0]+:8];
    endfunction

    function void clear_range(longint unsigned addr, int count);
      for (int i = 0; i < count; i++) write_byte(addr + i, 8'h00);
    endfunction

    function void allow_write(longint unsigned lo, longint unsigned bytes, string name);
      region_t region;
      region.lo = lo;
      region.hi = lo + bytes;
      region.name = name;
      write_regions.push_back(region);
    endfunction

    function void allow_read(longint unsigned lo, longint unsigned bytes, string name);
      region_t region;
      region.lo = lo;
      region.hi = lo + bytes;
      region.name = name;
      read_regions.push_back(region);
    endfunction

    function void keep(longint unsigned lo, longint unsigned bytes, string name);
      region_t region;
      region.lo = lo;
      region.hi = lo + bytes;
      region.name = name;
      if (bytes > 0) kept_regions.push_back(region);
    endfunction

    function void release_kept(string name);
      for (int i = kept_regions.size() - 1; i >= 0; i--)
        if (kept_regions[i].name == name) kept_regions.delete(i);
    endfunction

    function void inject(longint unsigned lo, longint unsigned bytes, bit write, int count,
                         string name);
      injection_t item;
      item.lo = lo;
      item.hi = lo + bytes;
      item.write = write;
      item.remaining = count;
      item.hits = 0;
      item.name = name;
      injections.push_back(item);
    endfunction

    function int injection_hits(string name);
      foreach (injections[i]) if (injections[i].name == name) return injections[i].hits;
      return -1;
    endfunction

    // True when a write to addr may have been refused by an injection: the line was
    // in a refused burst, or the address is in an injected range
    function bit write_injected(longint unsigned addr);
      if (refused_lines.exists(addr >> 6)) return 1;
      foreach (injections[i])
      if (injections[i].write && addr >= injections[i].lo && addr < injections[i].hi) return 1;
      return 0;
    endfunction

    function bit take_injection(longint unsigned lo, longint unsigned hi, bit write);
      foreach (injections[i]) begin
        if (injections[i].write == write && injections[i].remaining != 0 &&
            lo < injections[i].hi && hi > injections[i].lo) begin
          if (injections[i].remaining > 0) injections[i].remaining--;
          injections[i].hits++;
          return 1;
        end
      end
      return 0;
    endfunction

    function bit covered(ref region_t regions[$], input longint unsigned lo,
                         input longint unsigned hi);
      longint unsigned position = lo;
      bit moved = 1;
      while (position < hi && moved) begin
        moved = 0;
        foreach (regions[i]) begin
          if (position >= regions[i].lo && position < regions[i].hi) begin
            position = regions[i].hi;
            moved = 1;
          end
        end
      end
      return position >= hi;
    endfunction

    function void check_burst(string kind, int id, longint unsigned addr, int len, int size,
                              int burst, int cache, int prot);
      check(burst == 1, $sformatf("%s burst id %0d addr %h: AxBURST %0d, not INCR", kind, id,
                                  addr, burst));
      check(size == 6, $sformatf("%s burst id %0d addr %h: AxSIZE %0d, not 6", kind, id, addr,
                                 size));
      check(addr[5:0] == 0, $sformatf("%s burst id %0d addr %h not 64-byte aligned", kind, id,
                                      addr));
      check(len <= 64, $sformatf("%s burst id %0d addr %h: %0d beats", kind, id, addr, len));
      check((addr & 64'hFFF) + 64 * len <= 4096, $sformatf(
            "%s burst id %0d addr %h of %0d beats crosses 4 KB", kind, id, addr, len));
      check(cache == 4'b0011, $sformatf("%s burst id %0d: AxCACHE %b", kind, id, cache));
      check(prot == 0, $sformatf("%s burst id %0d: AxPROT %b", kind, id, prot));
    endfunction

    function int read_latency();
      return fixed_latency ? fixed_rd_lat : $urandom_range(rd_lat_max, rd_lat_min);
    endfunction

    function int write_latency(int id);
      int latency = fixed_latency ? fixed_wr_lat : $urandom_range(wr_lat_max, wr_lat_min);
      if (b_min_ids[id] && latency < b_min_latency) latency = b_min_latency;
      return latency;
    endfunction

    function int outstanding();
      return reads_out + writes_out + w_early_data.size();
    endfunction

    // ARREADY low for the cycles given, or until release_reads with 0
    function void hold_reads(int cycles);
      ar_held_until = cycles == 0 ? '1 : cycle + cycles;
    endfunction

    function void release_reads();
      ar_held_until = 0;
    endfunction

    function void hold_responses(longint unsigned lo, longint unsigned bytes, string name);
      region_t region;
      region.lo = lo;
      region.hi = lo + bytes;
      region.name = name;
      b_held.push_back(region);
    endfunction

    function bit response_held(longint unsigned addr);
      foreach (b_held[i]) if (addr >= b_held[i].lo && addr < b_held[i].hi) return 1;
      return 0;
    endfunction

    // Held responses are given their latency from the release on
    function void release_responses(string name);
      for (int i = b_held.size() - 1; i >= 0; i--) if (b_held[i].name == name) b_held.delete(i);
      foreach (bq[id, i])
        if (bq[id][i].ready_at == '1 && !response_held(bq[id][i].addr))
          bq[id][i].ready_at = cycle + write_latency(id);
    endfunction

    function void drop_all();
      foreach (rq[i]) rq[i].delete();
      foreach (bq[i]) bq[i].delete();
      wq.delete();
      w_early_data.delete();
      w_early_strobe.delete();
      w_early_last.delete();
      reads_out = 0;
      writes_out = 0;
      r_current = -1;
      r_valid = 0;
      b_valid = 0;
    endfunction

    function void drive_idle();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
      vif.bid <= '0;
      vif.bresp <= '0;
    endfunction

    // Handshakes seen at this edge
    function void accept_ar();
      burst_t item;
      item.addr = vif.araddr;
      item.len = vif.arlen + 1;
      item.id = vif.arid;
      item.beat = 0;
      item.ready_at = cycle + read_latency();
      item.order = order++;
      check_burst("read", item.id, item.addr, item.len, vif.arsize, vif.arburst, vif.arcache,
                  vif.arprot);
      check(covered(read_regions, item.addr, item.addr + 64 * item.len), $sformatf(
            "read id %0d addr %h of %0d beats outside every buffer", item.id, item.addr,
            item.len));
      item.error = take_injection(item.addr, item.addr + 64 * item.len, 0);
      for (int k = kept_regions.size() - 1; k >= 0; k--) begin
        if (item.addr < kept_regions[k].hi && item.addr + 64 * item.len > kept_regions[k].lo) begin
          fail($sformatf("read id %0d addr %h of %0d beats touches bytes %h to %h that %s must leave alone",
                         item.id, item.addr, item.len, kept_regions[k].lo, kept_regions[k].hi - 1,
                         kept_regions[k].name));
          kept_regions.delete(k);
        end
      end
      rq[item.id].push_back(item);
      if (first_ar_cycle[item.id] == 0) first_ar_cycle[item.id] = cycle;
      reads_out++;
      rd_bursts++;
      if (item.error) rd_error_bursts++;
      if (reads_out > max_reads_out) max_reads_out = reads_out;
      check(reads_out <= MZ_MAX_RD_OUTSTANDING, $sformatf("%0d reads outstanding", reads_out));
    endfunction

    function void accept_aw();
      burst_t item;
      item.addr = vif.awaddr;
      item.len = vif.awlen + 1;
      item.id = vif.awid;
      item.beat = 0;
      item.order = order++;
      check_burst("write", item.id, item.addr, item.len, vif.awsize, vif.awburst, vif.awcache,
                  vif.awprot);
      item.error = take_injection(item.addr, item.addr + 64 * item.len, 1);
      wq.push_back(item);
      if (first_aw_cycle[item.id] == 0) first_aw_cycle[item.id] = cycle;
      writes_out++;
      wr_bursts++;
      if (item.error) wr_error_bursts++;
      if (writes_out > max_writes_out) max_writes_out = writes_out;
      check(writes_out <= MZ_MAX_WR_OUTSTANDING, $sformatf("%0d writes outstanding",
                                                           writes_out));
    endfunction

    // A beat ahead of its address waits in w_early
    function void accept_w(logic [511:0] wdata, logic [63:0] strobe, logic wlast);
      burst_t item;
      longint unsigned addr;
      longint unsigned line;
      logic [511:0] data;
      bit last_expected;
      if (wq.size() == 0) begin
        w_early_data.push_back(wdata);
        w_early_strobe.push_back(strobe);
        w_early_last.push_back(wlast);
        return;
      end
      item = wq[0];
      addr = item.addr + 64 * item.beat;
      line = addr >> 6;
      last_expected = item.beat == item.len - 1;
      check(wlast == last_expected, $sformatf("write id %0d addr %h beat %0d of %0d: WLAST %0b",
                                              item.id, item.addr, item.beat, item.len, wlast));
      for (int b = 0; b < 64; b++) begin
        if (strobe[b] && !covered(write_regions, addr + b, addr + b + 1)) begin
          fail($sformatf("write id %0d to byte %h outside every buffer", item.id, addr + b));
          break;
        end
      end
      // Each kept range is reported once, at its first written byte
      for (int b = 0; b < 64; b++) begin
        for (int k = kept_regions.size() - 1; k >= 0; k--) begin
          if (strobe[b] && addr + b >= kept_regions[k].lo && addr + b < kept_regions[k].hi) begin
            fail($sformatf("write id %0d to byte %h, which %s must leave as it is", item.id,
                           addr + b, kept_regions[k].name));
            kept_regions.delete(k);
          end
        end
      end
      for (int g = 0; g < 4; g++)
      if (strobe[16*g+:16] != 0 && !granule_written.exists(4 * line + g))
        granule_written[4*line+g] = cycle;
      mz_soft_map::note_beat(addr, strobe, item.id);
      if (item.id == MZ_WID_HARQ && strobe != 0) begin
        harq_line_writes[line] = harq_line_writes.exists(line) ? harq_line_writes[line] + 1 : 1;
        harq_line_cycle[line] = cycle;
      end
      if (strobe != 0) begin
        line_last_write[line] = cycle;
        line_last_id[line] = item.id;
      end
      if (item.error) refused_lines[line] = 1;
      else begin
        data = lines.exists(line) ? lines[line] : '0;
        for (int b = 0; b < 64; b++) if (strobe[b]) data[8*b+:8] = wdata[8*b+:8];
        lines[line] = data;
      end
      wq[0].beat++;
      if (wlast || wq[0].beat == item.len) begin
        item = wq.pop_front();
        item.ready_at = response_held(item.addr) ? '1 : cycle + write_latency(item.id);
        bq[item.id].push_back(item);
      end
    endfunction

    function void accept_early();
      while (wq.size() != 0 && w_early_data.size() != 0) begin
        logic [511:0] data = w_early_data.pop_front();
        logic [63:0] strobe = w_early_strobe.pop_front();
        logic last = w_early_last.pop_front();
        accept_w(data, strobe, last);
      end
    endfunction

    function int pick(ref burst_t queues[16][$], input bit continuing, input int current);
      int candidates[$];
      int best;
      if (continuing) return current;
      for (int id = 0; id < 16; id++) begin
        if (queues[id].size() != 0 && queues[id][0].ready_at <= cycle) candidates.push_back(id);
      end
      if (candidates.size() == 0) return -1;
      if (reorder) return candidates[$urandom_range(candidates.size()-1, 0)];
      best = candidates[0];
      foreach (candidates[i]) if (queues[candidates[i]][0].order < queues[best][0].order) best = candidates[i];
      return best;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          drop_all();
          drive_idle();
          continue;
        end

        // HANDSHAKES
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) accept_ar();
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) accept_aw();
        accept_early();
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1) accept_w(vif.wdata, vif.wstrb, vif.wlast);
        if (r_valid && vif.rready === 1'b1) begin
          rq[r_id][0].beat++;
          if (rq[r_id][0].beat == rq[r_id][0].len) begin
            void'(rq[r_id].pop_front());
            reads_out--;
            r_current = -1;
          end else begin
            r_current = r_id;
          end
          r_valid = 0;
        end
        if (b_valid && vif.bready === 1'b1) begin
          burst_t item = bq[b_id].pop_front();
          last_b_cycle[b_id] = cycle;
          last_b_addr[b_id] = item.addr;
          writes_out--;
          b_valid = 0;
        end

        // READ DATA
        if (!r_valid) begin
          int id = pick(rq, !interleave && r_current >= 0, r_current);
          if (id >= 0 && (fixed_latency || chance(r_valid_pct))) begin
            burst_t item = rq[id][0];
            longint unsigned line = (item.addr >> 6) + item.beat;
            r_valid = 1;
            r_id = id;
            vif.rid <= 4'(id);
            vif.rdata <= lines.exists(line) ? lines[line] : '0;
            vif.rresp <= item.error ? 2'b10 : 2'b00;
            vif.rlast <= item.beat == item.len - 1;
          end
        end
        vif.rvalid <= r_valid;

        // WRITE RESPONSES
        if (!b_valid) begin
          int id = pick(bq, 0, -1);
          if (id >= 0 && (fixed_latency || chance(b_valid_pct))) begin
            b_valid = 1;
            b_id = id;
            vif.bid <= 4'(id);
            vif.bresp <= bq[id][0].error ? wr_error_resp : 2'b00;
          end
        end
        vif.bvalid <= b_valid;

        // READY
        vif.arready <= cycle >= ar_held_until && (fixed_latency || chance(ar_ready_pct));
        vif.awready <= fixed_latency || chance(aw_ready_pct);
        vif.wready <= (wq.size() != 0 || w_early_data.size() < 64) && (fixed_latency || chance(w_ready_pct));
      end
    endtask
  endclass

  // JOB
  class mz_job;
    string name;
    int index;
    int queue;
    int sq_index;
    bit tag_in_use;
    bit packet_only;  // a bare packet with no descriptor
    int packet_tag;
    logic [511:0] desc;
    int packet_len[$];
    int packet_start[$];
    byte llr[$];
    byte sent_tb[$];  // transport block the vectors were built from
    byte tb_in[$];  // encode: transport block placed at IN_ADDR
    bit in_rd_err;  // encode: an input read is answered with an error
    bit ctx_rd_err;  // CBG decode: the context read is answered with an error

    // injections and outcome
    bit data_wr_err;
    bit harq_rd_err[256];
    bit harq_wr_err[256];
    int outcome;

    // expected
    int exp_status;
    int exp_desc_err;
    byte exp_tb[$];
    byte exp_cbs[$];
    byte exp_harq[$];
    byte exp_soft[$];
    byte soft_before[$];  // soft area and CB status slots as they were at submission
    byte cbs_before[$];
    int soft_key[$];  // soft map key of each code block
    logic [511:0] exp_cpl;
    int exp_num_cbs;
    byte exp_out[$];  // encode: output bytes at OUT_ADDR
    int exp_g;
    int exp_cover_cols;
    logic [511:0] cpl_mask = '1;  // record bits compared
    byte exp_ctx[$];  // CBG decode: context left in memory
    byte exp_ctx_abort[$];  // and after an abort
    bit exp_ctx_read;
    bit exp_ctx_written;
    bit exp_tb_written[$];
    bit ctx_checked;

    // seen
    bit done;
    logic [511:0] seen_cpl;
    int packets_sent;
    int beats_sent;
    longint unsigned first_beat_cycle;
    longint unsigned last_beat_cycle;
    longint unsigned done_cycle;

    function longint unsigned field(int position, int width);
      logic [511:0] value = desc >> position;
      longint unsigned result = 0;
      for (int i = 0; i < width && i < 64; i++) result[i] = value[i];
      return result;
    endfunction

    function void set_field(int position, int width, longint unsigned value);
      for (int i = 0; i < width; i++) desc[position+i] = value[i];
    endfunction

    function int op();
      return int'(field(MZ_D_OP, 2));
    endfunction
    function int tag();
      return packet_only ? packet_tag : int'(field(MZ_D_TAG, 8));
    endfunction
    function int cbs();
      return int'(field(MZ_D_C, 8));
    endfunction
    function int ncb();
      return int'(field(MZ_D_NCB, 16));
    endfunction
    function int stride();
      return (ncb() + 63) / 64 * 64;
    endfunction
    function int tbs();
      return int'(field(MZ_D_TBS, 24));
    endfunction
    function int harq_en();
      return int'(field(MZ_D_HARQ_EN, 1));
    endfunction
    function int new_data();
      return int'(field(MZ_D_NEW_DATA, 1));
    endfunction
    function int soft_en();
      return int'(field(MZ_D_SOFT_EN, 1));
    endfunction
    function int harq_keep();
      return int'(field(MZ_D_HARQ_KEEP, 1));
    endfunction
    function int e_of(int r);
      return j_of(r) < int'(field(MZ_D_EA_COUNT, 8)) ? int'(field(MZ_D_EA, 16)) :
          int'(field(MZ_D_EB, 16));
    endfunction
    function int soft_offset(int r);
      int sum = 0;
      for (int i = 0; i < r; i++) if (scheduled(i)) sum += e_of(i);
      return sum;
    endfunction

    // Code-block groups: without CBG_EN every block is scheduled and j = r
    function int cbg_en();
      return int'(field(MZ_D_CBG_EN, 1));
    endfunction
    function int cbg_max();
      return int'(field(MZ_D_CBG_MAX, 4));
    endfunction
    function int cbgti();
      return int'(field(MZ_D_CBGTI, 8));
    endfunction
    function int groups();
      return cbg_max() < cbs() ? cbg_max() : cbs();
    endfunction
    function int group_of(int r);
      return mz_dpi_cbg_group_of(cbs(), cbg_max(), r);
    endfunction
    function bit scheduled(int r);
      int m;
      if (!cbg_en()) return 1;
      m = group_of(r);
      return m >= 0 && cbgti()[m];
    endfunction
    function int j_of(int r);
      int j = 0;
      for (int i = 0; i < r; i++) if (scheduled(i)) j++;
      return j;
    endfunction
    function int cprime();
      return j_of(cbs());
    endfunction
    function int block_of_packet(int p);
      for (int r = 0; r < cbs(); r++) if (scheduled(r) && j_of(r) == p) return r;
      return p;
    endfunction
    function longint unsigned ctx_addr();
      return cbs_addr() + 64 * ((cbs() + 3) / 4);
    endfunction
    function int cookie();
      return int'(field(MZ_D_COOKIE, 16));
    endfunction
    function longint unsigned harq_addr();
      return field(MZ_D_HARQ_ADDR, 64);
    endfunction
    function longint unsigned out_addr();
      return field(MZ_D_OUT_ADDR, 64);
    endfunction
    function longint unsigned in_addr();
      return field(MZ_D_IN_ADDR, 64);
    endfunction
    function int g();
      int ea_count = int'(field(MZ_D_EA_COUNT, 8));
      int ea = int'(field(MZ_D_EA, 16));
      int eb = int'(field(MZ_D_EB, 16));
      return ea_count * ea + (cprime() - ea_count) * eb;
    endfunction
    function longint unsigned cbs_addr();
      return field(MZ_D_CBS_ADDR, 64);
    endfunction
    function int beats(int r);
      return (packet_len[r] + 63) / 64;
    endfunction
    function int total_beats();
      int sum = 0;
      foreach (packet_len[r]) sum += beats(r);
      return sum;
    endfunction

    function void add_packet(int length);
      packet_start.push_back(llr.size());
      packet_len.push_back(length);
    endfunction

    function string describe();
      return $sformatf("job %s (queue %0d, index %0d, tag %0d)", name, queue, sq_index, tag());
    endfunction
  endclass

  localparam int OUTCOME_MODEL = 0;  // the record and data the model gives
  localparam int OUTCOME_MODEL_OR_ABORT = 1;  // either, with later jobs of the queue aborted
  localparam int OUTCOME_ABORT = 2;  // status 3
  localparam int OUTCOME_HALT = 3;  // no record seen: its write fails and the queue halts

  // DEMAPPER SOURCE
  class mz_demapper;
    virtual mz_axis_if vif;
    mz_job packets_job[$];
    int packets_index[$];
    int gap_pct = 10;
    int packet_gap_max = 6;
    int pause_job = -1;  // stop sending at beat pause_beat of packet pause_packet of this job
    int pause_packet;
    int pause_beat;
    bit paused;
    int total_beats;

    mz_job job;
    int packet;
    int beat;
    bit valid;
    int gap;
    bit in_reset;

    function new(virtual mz_axis_if vif);
      this.vif = vif;
    endfunction

    function void send(mz_job job, int first, int count);
      for (int r = first; r < first + count; r++) begin
        packets_job.push_back(job);
        packets_index.push_back(r);
      end
    endfunction

    function bit busy();
      return job != null || packets_job.size() != 0;
    endfunction

    function void flush();
      packets_job.delete();
      packets_index.delete();
      job = null;
      valid = 0;
      paused = 0;
      pause_job = -1;
    endfunction

    function void release_pause();
      paused = 0;
      pause_job = -1;
    endfunction

    function logic [511:0] beat_data();
      logic [511:0] data;
      int base = job.packet_start[packet] + 64 * beat;
      for (int i = 0; i < 64; i++) begin
        if (64 * beat + i < job.packet_len[packet]) data[8*i+:8] = job.llr[base+i];
        else data[8*i+:8] = 8'($urandom());
      end
      return data;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        // Packets queued during reset are kept for the first cycle after it
        if (!vif.rst_n) begin
          if (!in_reset) flush();
          in_reset = 1;
          vif.tvalid <= 1'b0;
          vif.tlast <= 1'b0;
          vif.tdata <= '0;
          vif.tuser <= '0;
          continue;
        end
        in_reset = 0;

        if (valid && vif.tready === 1'b1) begin
          total_beats++;
          job.beats_sent++;
          if (job.beats_sent == 1) job.first_beat_cycle = cycle;
          valid = 0;
          beat++;
          if (beat == job.beats(packet)) begin
            job.packets_sent++;
            if (job.packets_sent == job.packet_len.size()) job.last_beat_cycle = cycle;
            job = null;
            gap = $urandom_range(packet_gap_max, 0);
          end
        end

        if (!valid && job == null && packets_job.size() != 0) begin
          if (gap > 0) begin
            gap--;
          end else begin
            job = packets_job.pop_front();
            packet = packets_index.pop_front();
            beat = 0;
          end
        end

        if (job != null && pause_job == job.index && packet == pause_packet && beat == pause_beat)
          paused = 1;

        if (!valid && job != null && !paused && !chance(gap_pct)) begin
          valid = 1;
          vif.tdata <= beat_data();
          vif.tuser <= 8'(job.tag());
          vif.tlast <= beat == job.beats(packet) - 1;
        end
        vif.tvalid <= valid;
      end
    endtask
  endclass

  // HOST
  class mz_host;
    virtual mz_axil_if vif;
    mz_ddr ddr;
    mz_demapper source;
    semaphore bus;
    int llr_w;
    int harq_w;
    int lanes;

    longint unsigned sq_base[8];
    int sq_size[8];
    int sq_tail[8];
    longint unsigned cq_base[8];
    int cq_size[8];
    int cq_head[8];
    bit service_on[8];
    bit halted[8];
    bit aborted_seen[8];
    mz_job expected[8][$];
    mz_job jobs[$];
    int records_seen;
    int b_timeout = 20000;

    byte shadow[longint unsigned];
    bit shadow_undefined[longint unsigned];  // HARQ areas of aborted jobs, keyed by area address
    mz_job harq_writer[longint unsigned];

    int cbs_decoded;
    int cbs_failed;
    int bytes_compared[string];
    int soft_blocks_compared;  // soft output of a block with a status record, against the model
    int soft_blocks_kept;  // soft output of a block without one, against its old bytes
    int soft_saturated;  // compared soft bytes at +-(2^(LLR_W-1) - 1)
    int keep_areas_checked;  // HARQ areas found unchanged after a HARQ_KEEP job

    // Encoder monitor results, kept here so that tests read them without a path into the design
    static int unsigned enc_blocks_checked;
    static int enc_header_job[$];
    static int enc_header_cb[$];
    static longint unsigned enc_header_cycle[$];
    static mz_job enc_by_output[longint unsigned];  // encode jobs by OUT_ADDR
    static longint unsigned enc_header_start[$];  // first column write of each block
    static longint unsigned enc_job_event[longint unsigned];  // job event cycle by OUT_ADDR

    function new(virtual mz_axil_if vif, mz_ddr ddr, mz_demapper source, int llr_w, int harq_w,
                 int lanes);
      this.vif = vif;
      this.ddr = ddr;
      this.source = source;
      this.llr_w = llr_w;
      this.harq_w = harq_w;
      this.lanes = lanes;
      bus = new(1);
    endfunction

    function void drive_idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
      vif.awaddr <= '0;
      vif.awprot <= '0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.araddr <= '0;
      vif.arprot <= '0;
    endfunction

    // Models reset with the block: outstanding register accesses are dropped
    function void reset();
      drive_idle();
      foreach (service_on[q]) service_on[q] = 0;
      bus = new(1);
      records_seen = 0;
      cbs_decoded = 0;
      cbs_failed = 0;
    endfunction

    // REGISTER ACCESS
    task write32(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
      bit aw_done;
      bit w_done;
      int waited;
      bit [1:0] order = 2'($urandom_range(2, 0));
      bus.get();
      aw_done = 0;
      w_done = 0;
      if (order != 2) begin
        vif.awvalid <= 1'b1;
        vif.awaddr <= addr;
        vif.awprot <= 3'b000;
      end
      if (order != 1) begin
        vif.wvalid <= 1'b1;
        vif.wdata <= data;
        vif.wstrb <= strobe;
      end
      vif.bready <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk);
        waited++;
        if (!vif.rst_n) break;
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
        if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
          check(aw_done && w_done, $sformatf("register write %h answered before its address and data",
                                            addr));
          check(vif.bresp == 2'b00, $sformatf("register write %h: BRESP %0d", addr, vif.bresp));
          vif.bready <= 1'b0;
          break;
        end
        if (!aw_done && vif.awvalid !== 1'b1) begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= addr;
          vif.awprot <= 3'b000;
        end
        if (!w_done && vif.wvalid !== 1'b1) begin
          vif.wvalid <= 1'b1;
          vif.wdata <= data;
          vif.wstrb <= strobe;
        end
        if (waited > b_timeout) begin
          fail($sformatf("register write %h not answered", addr));
          drive_idle();
          break;
        end
      end
      bus.put();
    endtask

    task read32(bit [11:0] addr, output bit [31:0] data);
      int waited = 0;
      bit ar_done = 0;
      bus.get();
      data = '0;
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      vif.arprot <= 3'b000;
      vif.rready <= 1'b1;
      forever begin
        @(posedge vif.clk);
        waited++;
        if (!vif.rst_n) break;
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          ar_done = 1;
          vif.arvalid <= 1'b0;
        end
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
          check(ar_done, $sformatf("register read %h answered before its address", addr));
          check(vif.rresp == 2'b00, $sformatf("register read %h: RRESP %0d", addr, vif.rresp));
          check(!$isunknown(vif.rdata), $sformatf("register read %h: data %h", addr, vif.rdata));
          data = vif.rdata;
          vif.rready <= 1'b0;
          break;
        end
        if (waited > b_timeout) begin
          fail($sformatf("register read %h not answered", addr));
          drive_idle();
          break;
        end
      end
      bus.put();
    endtask

    function bit [11:0] qreg(int q, bit [11:0] offset);
      return MZ_R_QUEUE + 12'(q) * MZ_R_QUEUE_STRIDE + offset;
    endfunction

    task qwrite(int q, bit [11:0] offset, bit [31:0] data);
      write32(qreg(q, offset), data);
    endtask

    task qread(int q, bit [11:0] offset, output bit [31:0] data);
      read32(qreg(q, offset), data);
    endtask

    // RINGS
    task setup_queue(int q, longint unsigned sq_base_addr, int sq_entries,
                     longint unsigned cq_base_addr, int cq_entries, bit irq_enable = 1);
      sq_base[q] = sq_base_addr;
      sq_size[q] = sq_entries;
      sq_tail[q] = 0;
      cq_base[q] = cq_base_addr;
      cq_size[q] = cq_entries;
      cq_head[q] = 0;
      halted[q] = 0;
      aborted_seen[q] = 0;
      ddr.allow_read(sq_base_addr, 64 * sq_entries, $sformatf("SQ %0d", q));
      ddr.allow_write(cq_base_addr, 64 * cq_entries, $sformatf("CQ %0d", q));
      qwrite(q, MZ_RQ_SQ_BASE_LO, sq_base_addr[31:0]);
      qwrite(q, MZ_RQ_SQ_BASE_HI, sq_base_addr[63:32]);
      qwrite(q, MZ_RQ_SQ_SIZE, sq_entries);
      qwrite(q, MZ_RQ_SQ_HEAD, 0);
      qwrite(q, MZ_RQ_SQ_TAIL, 0);
      qwrite(q, MZ_RQ_CQ_BASE_LO, cq_base_addr[31:0]);
      qwrite(q, MZ_RQ_CQ_BASE_HI, cq_base_addr[63:32]);
      qwrite(q, MZ_RQ_CQ_SIZE, cq_entries);
      qwrite(q, MZ_RQ_CQ_HEAD, 0);
      qwrite(q, MZ_RQ_CQ_TAIL, 0);
      qwrite(q, MZ_RQ_IRQ_EN, irq_enable);
      qwrite(q, MZ_RQ_CTRL, 1 << MZ_QCTRL_ENABLE);
      service_on[q] = irq_enable;
    endtask

    // Expected results of a job from the model, in submission order
    function void predict(mz_job job);
      int status;
      int c;
      int stride;
      longint unsigned area;
      if (job.op() == 1) begin
        predict_encode(job);
        return;
      end
      void'(mz_dpi_job_reset());
      void'(mz_dpi_job_params(llr_w, harq_w, lanes, 1));
      for (int i = 0; i < 16; i++) void'(mz_dpi_job_set_desc(i, job.desc[32*i+:32]));
      void'(mz_dpi_job_set_ring(job.queue, job.sq_index));
      void'(mz_dpi_job_set_tag_in_use(job.tag_in_use));
      foreach (job.packet_len[r])
      for (int i = 0; i < job.packet_len[r]; i++)
      void'(mz_dpi_job_push_llr(job.block_of_packet(r), job.llr[job.packet_start[r]+i]));
      if (job.cbg_en()) cbg_model_inputs(job);
      c = job.cbs();
      stride = job.stride();
      area = job.harq_addr();
      if (job.op() == 0 && job.harq_en() && !job.new_data()) begin
        check(!shadow_undefined.exists(area), $sformatf(
              "%s combines onto the HARQ area of an aborted job", job.describe()));
        for (int i = 0; i < c * stride; i++)
        if (shadow.exists(area + i)) void'(mz_dpi_job_set_stored(i, shadow[area+i]));
      end
      for (int r = 0; r < 256; r++) begin
        if (job.harq_rd_err[r]) void'(mz_dpi_job_set_harq_rd_err(r));
        if (job.harq_wr_err[r]) void'(mz_dpi_job_set_harq_wr_err(r));
      end
      if (job.data_wr_err) void'(mz_dpi_job_set_data_wr_err());
      status = mz_dpi_job_run();
      if (status < 0) begin
        fail($sformatf("model refused %s: %0d", job.describe(), status));
        return;
      end
      job.exp_status = status;
      job.exp_desc_err = mz_dpi_job_desc_err();
      job.exp_tb.delete();
      for (int i = 0; i < mz_dpi_job_out_len(); i++) job.exp_tb.push_back(8'(mz_dpi_job_out_byte(i)));
      job.exp_num_cbs = mz_dpi_job_num_cbs();
      job.exp_cbs.delete();
      for (int r = 0; r < job.exp_num_cbs; r++)
      for (int w = 0; w < 4; w++) begin
        bit [31:0] word = mz_dpi_job_cbs_word(r, w);
        for (int b = 0; b < 4; b++) job.exp_cbs.push_back(word[8*b+:8]);
      end
      job.exp_harq.delete();
      for (int i = 0; i < mz_dpi_job_harq_len(); i++)
      job.exp_harq.push_back(8'(mz_dpi_job_harq_byte(i)));
      job.exp_soft.delete();
      for (int i = 0; i < mz_dpi_job_soft_len(); i++)
      job.exp_soft.push_back(8'(mz_dpi_job_soft_byte(i)));
      for (int w = 0; w < 16; w++) job.exp_cpl[32*w+:32] = mz_dpi_job_cpl_word(w);
      if (job.cbg_en()) cbg_model_outputs(job);

      // Shadow of the HARQ memory that later jobs combine onto
      if (job.exp_desc_err == 0 && job.exp_harq.size() != 0) begin
        if (job.outcome == OUTCOME_MODEL) begin
          foreach (job.exp_harq[i])
          if (!ddr.write_injected(area + i) && job.scheduled(i / stride))
            shadow[area+i] = job.exp_harq[i];
          if (shadow_undefined.exists(area)) shadow_undefined.delete(area);
        end else begin
          shadow_undefined[area] = 1;
        end
      end
    endfunction

    // CBG DECODE
    // The context is taken from memory when the job is posted: software posts a CBG retransmission
    // only after the completion of the transmission before it.
    function void cbg_model_inputs(mz_job job);
      if (job.op() != 0) return;
      // A job that carries every group reads no context, and must write the whole beat over this
      if (job.groups() > 0 && job.cbgti() == (1 << job.groups()) - 1)
        for (int i = 0; i < 64; i++) ddr.write_byte(job.ctx_addr() + i, 8'($urandom()));
      for (int w = 0; w < 16; w++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = ddr.read_byte(job.ctx_addr() + 4 * w + b);
        void'(mz_dpi_job_set_ctx(w, word));
      end
      if (job.ctx_rd_err) void'(mz_dpi_job_set_ctx_rd_err());
    endfunction

    function void cbg_model_outputs(mz_job job);
      job.exp_ctx.delete();
      job.exp_ctx_abort.delete();
      job.exp_tb_written.delete();
      job.ctx_checked = 0;
      if (job.op() != 0) return;
      job.exp_ctx_read = mz_dpi_job_ctx_read() == 1;
      job.exp_ctx_written = mz_dpi_job_ctx_written() == 1;
      for (int w = 0; w < 16; w++) begin
        bit [31:0] word = mz_dpi_job_ctx_word(w);
        for (int b = 0; b < 4; b++) job.exp_ctx.push_back(word[8*b+:8]);
      end
      for (int i = 0; i < job.exp_tb.size(); i++) job.exp_tb_written.push_back(mz_dpi_job_out_written(i) == 1);
      if (job.exp_desc_err != 0) return;

      // The context an abort leaves
      void'(mz_dpi_job_reset());
      void'(mz_dpi_job_params(llr_w, harq_w, lanes, 1));
      for (int i = 0; i < 16; i++) void'(mz_dpi_job_set_desc(i, job.desc[32*i+:32]));
      void'(mz_dpi_job_set_ring(job.queue, job.sq_index));
      foreach (job.packet_len[r])
      for (int i = 0; i < job.packet_len[r]; i++)
      void'(mz_dpi_job_push_llr(job.block_of_packet(r), job.llr[job.packet_start[r]+i]));
      cbg_model_inputs(job);
      void'(mz_dpi_job_set_abort());
      if (mz_dpi_job_run() != MZ_ST_ABORTED) fail($sformatf("model refused the abort of %s", job.describe()));
      for (int w = 0; w < 16; w++) begin
        bit [31:0] word = mz_dpi_job_ctx_word(w);
        for (int b = 0; b < 4; b++) job.exp_ctx_abort.push_back(word[8*b+:8]);
      end
    endfunction

    // Bytes a CBG job must leave as they are: everything of a block not scheduled, the bytes
    // around its soft output and around its context beat, and the context of a job that writes none
    function void cbg_keep(mz_job job);
      int c = job.cbs();
      int payload_bytes;
      if (!job.cbg_en() || job.op() != 0) return;
      if (job.exp_desc_err != 0) begin
        ddr.keep(job.ctx_addr(), 64, job.name);
        return;
      end
      ddr.allow_write(job.ctx_addr(), 64, {job.name, " context"});
      ddr.allow_read(job.ctx_addr(), 64, {job.name, " context"});
      ddr.keep(job.cbs_addr() + 16 * c, job.ctx_addr() - job.cbs_addr() - 16 * c, {job.name});
      ddr.keep(job.ctx_addr() + 64, 64, job.name);
      payload_bytes = (int'(job.field(MZ_D_KP, 16)) - (c > 1 ? 24 : 0)) / 8;
      for (int r = 0; r < c; r++) begin
        int first = r * payload_bytes;
        int last = (r + 1) * payload_bytes < job.tbs() / 8 ? (r + 1) * payload_bytes : job.tbs() / 8;
        if (job.scheduled(r)) continue;
        if (last > first) ddr.keep(job.out_addr() + first, last - first, job.name);
        ddr.keep(job.cbs_addr() + 16 * r, 16, job.name);
        if (job.harq_en()) ddr.keep(job.harq_addr() + r * job.stride(), job.stride(), job.name);
      end
      if (job.soft_en()) begin
        ddr.keep(job.in_addr() - 64, 64, job.name);
        ddr.keep(job.in_addr() + job.g(), 64, job.name);
      end
    endfunction

    // Data of a CBG job with the model's record: the scheduled blocks' bytes, the counts of
    // decoded blocks
    function void check_cbg_data(mz_job job);
      byte block_bytes[$];
      for (int i = 0; i < job.exp_tb.size(); i++) begin
        if (!job.exp_tb_written[i]) continue;
        block_bytes.delete();
        while (i < job.exp_tb.size() && job.exp_tb_written[i]) block_bytes.push_back(job.exp_tb[i++]);
        compare_bytes($sformatf("%s transport block from byte %0d", job.name, i - block_bytes.size()),
                      job.out_addr() + i - block_bytes.size(), block_bytes, "transport block");
      end
      for (int r = 0; r < job.exp_num_cbs; r++) begin
        if (!job.scheduled(r)) continue;
        block_bytes = job.exp_cbs[16*r:16*r+15];
        compare_bytes($sformatf("%s CB %0d status", job.name, r), job.cbs_addr() + 16 * r, block_bytes,
                      "CB status");
        if (job.exp_harq.size() != 0 && harq_writer[job.harq_addr()] == job) begin
          block_bytes = job.exp_harq[r*job.stride():(r+1)*job.stride()-1];
          compare_bytes($sformatf("%s CB %0d HARQ write-back", job.name, r),
                        job.harq_addr() + r * job.stride(), block_bytes, "HARQ");
        end
        cbs_decoded++;
        if (!job.exp_cbs[16*r][MZ_S_PASS]) cbs_failed++;
      end
    endfunction

    // The context beat in memory when the record is seen. A refused first write must have been
    // rewritten, so injections are not skipped here.
    function void check_context(mz_job job, bit aborted, longint unsigned record_addr);
      int mismatches = 0;
      longint unsigned ctx_line = job.ctx_addr() >> 6;
      longint unsigned record_line = record_addr >> 6;
      if (job.op() != 0 || !job.cbg_en() || job.exp_desc_err != 0) return;
      // Both go out on the queue's write ID, so a context beat ahead of the record's beat also
      // has its response first
      check(ddr.line_last_write.exists(ctx_line) && ddr.line_last_write.exists(record_line) &&
            ddr.line_last_write[ctx_line] < ddr.line_last_write[record_line], $sformatf(
            "%s: context at %h not written ahead of the record at %h", job.name, job.ctx_addr(),
            record_addr));
      check(ddr.line_last_id.exists(ctx_line) && ddr.line_last_id[ctx_line] == job.queue, $sformatf(
            "%s: context written with ID %0d, not the queue's", job.name,
            ddr.line_last_id.exists(ctx_line) ? ddr.line_last_id[ctx_line] : -1));
      for (int i = 0; i < 64; i++) begin
        byte seen = ddr.read_byte(job.ctx_addr() + i);
        byte expected_byte = aborted ? job.exp_ctx_abort[i] : job.exp_ctx[i];
        check_count++;
        bytes_compared["CBG context"]++;
        if (seen !== expected_byte && mismatches++ < 6)
          fail($sformatf("%s context byte %0d at %h: %h, expected %h%s", job.name, i, job.ctx_addr() + i,
                         seen, expected_byte, aborted ? " (aborted)" : ""));
      end
      job.ctx_checked = 1;
    endfunction

    // Encode jobs from the encode model. The bytes and the TB CRC of a job whose input read failed are
    // undefined, so only its other record fields are compared.
    function void predict_encode(mz_job job);
      int status;
      void'(mz_dpi_enc_reset());
      for (int i = 0; i < 16; i++) void'(mz_dpi_enc_set_desc(i, job.desc[32*i+:32]));
      void'(mz_dpi_enc_set_ring(job.queue, job.sq_index));
      foreach (job.tb_in[i]) void'(mz_dpi_enc_set_tb(i, job.tb_in[i]));
      if (job.in_rd_err) void'(mz_dpi_enc_set_in_rd_err());
      if (job.data_wr_err) void'(mz_dpi_enc_set_data_wr_err());
      status = mz_dpi_enc_run();
      if (status < 0) begin
        fail($sformatf("encode model refused %s: %0d", job.describe(), status));
        return;
      end
      job.exp_status = status;
      job.exp_desc_err = mz_dpi_enc_desc_err();
      job.exp_num_cbs = 0;
      job.exp_tb.delete();
      job.exp_cbs.delete();
      job.exp_harq.delete();
      job.exp_out.delete();
      for (int i = 0; i < mz_dpi_enc_out_len(); i++) job.exp_out.push_back(8'(mz_dpi_enc_out_byte(i)));
      job.exp_g = job.exp_desc_err == 0 ? mz_dpi_enc_g() : 0;
      job.exp_cover_cols = job.exp_desc_err == 0 ? mz_dpi_enc_cover_cols() : 0;
      for (int w = 0; w < 16; w++) job.exp_cpl[32*w+:32] = mz_dpi_enc_cpl_word(w);
      job.cpl_mask = '1;
      if (job.in_rd_err) job.cpl_mask[MZ_C_TB_CRC+:24] = '0;
    endfunction

    // Aborted and fetch-error records hold only their first fields
    function logic [511:0] short_record(mz_job job, int status);
      logic [511:0] record = '0;
      record[MZ_C_STATUS+:8] = 8'(status);
      if (status != MZ_ST_FETCH_ERR) begin
        record[MZ_C_TAG+:8] = 8'(job.tag());
        record[MZ_C_COOKIE+:16] = 16'(job.cookie());
      end
      record[MZ_C_SQ_INDEX+:16] = 16'(job.sq_index);
      record[MZ_C_QUEUE+:3] = 3'(job.queue);
      if (status == MZ_ST_ABORTED) record[MZ_C_DESC_ERR+:8] = 8'(job.exp_desc_err);
      return record;
    endfunction

    // Posts the descriptor; packets are sent by the caller
    task submit(mz_job job, bit ring_doorbell = 1);
      int q = job.queue;
      int c;
      // A slot is free once SQ_HEAD has passed it. SQ_HEAD is read only while the jobs still
      // waiting for their records could fill the ring, since SQ_HEAD never lags the records.
      while (expected[q].size() >= sq_size[q] - 1) begin
        bit [31:0] head;
        qread(q, MZ_RQ_SQ_HEAD, head);
        if ((sq_tail[q] + 1) % sq_size[q] != head) break;
        repeat (16) @(posedge vif.clk);
      end
      job.sq_index = sq_tail[q];
      predict(job);
      c = job.cbs();
      if (job.exp_desc_err == 0 && job.op() == 0) begin
        ddr.allow_write(job.out_addr(), job.tbs() / 8, {job.name, " output"});
        ddr.allow_write(job.cbs_addr(), 16 * c, {job.name, " CB status"});
        if (job.harq_en() && !job.harq_keep()) begin
          ddr.allow_write(job.harq_addr(), c * job.stride(), {job.name, " HARQ"});
          harq_writer[job.harq_addr()] = job;
        end
        ddr.allow_read(job.harq_addr(), c * job.stride(), {job.name, " HARQ"});
        if (job.soft_en()) enter_soft(job);
      end
      if (job.op() == 0) cbg_keep(job);
      // An encode job reads whole beats up to the one holding the last TB byte and writes bytes
      // 0 to ceil(G/8) - 1 of its output, nothing else
      if (job.op() == 1) begin
        enc_by_output[job.out_addr()] = job;
        foreach (job.tb_in[i]) ddr.write_byte(job.in_addr() + i, job.tb_in[i]);
        if (job.exp_desc_err == 0) begin
          ddr.allow_read(job.in_addr(), (job.tbs() / 8 + 63) / 64 * 64, {job.name, " input"});
          ddr.allow_write(job.out_addr(), (job.exp_g + 7) / 8, {job.name, " output"});
        end
      end
      for (int i = 0; i < 64; i++)
      ddr.write_byte(sq_base[q] + 64 * sq_tail[q] + i, job.desc[8*i+:8]);
      sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
      expected[q].push_back(job);
      jobs.push_back(job);
      if (ring_doorbell) qwrite(q, MZ_RQ_SQ_TAIL, sq_tail[q]);
    endtask

    task doorbell(int q);
      qwrite(q, MZ_RQ_SQ_TAIL, sq_tail[q]);
    endtask

    // Soft area filled with random bytes, so that a block that writes nothing can be told apart
    function void enter_soft(mz_job job);
      longint unsigned area = job.in_addr();
      int g = job.g();
      job.soft_before.delete();
      job.cbs_before.delete();
      job.soft_key.delete();
      for (int i = 0; i < g; i++) begin
        byte value = 8'($urandom());
        ddr.write_byte(area + i, value);
        job.soft_before.push_back(value);
      end
      for (int i = 0; i < 16 * job.cbs(); i++) job.cbs_before.push_back(ddr.read_byte(job.cbs_addr() + i));
      ddr.allow_write(area, g, {job.name, " soft output"});
      for (int r = 0; r < job.cbs(); r++)
        if (!job.scheduled(r)) job.soft_key.push_back(-1);
        else
        job.soft_key.push_back(mz_soft_map::add(area + job.soft_offset(r),
                                                area + job.soft_offset(r) + job.e_of(r),
                                                job.cbs_addr() + 16 * r, job.queue,
                                                $sformatf("%s CB %0d", job.name, r)));
    endfunction

    // Soft output of each block: the model's bytes where the block wrote its status record, its old
    // bytes where it did not
    function void check_soft(mz_job job, bit as_model);
      int limit = (1 << (llr_w - 1)) - 1;
      for (int r = 0; r < job.cbs() && r < job.soft_key.size(); r++) begin
        int offset = job.soft_offset(r);
        int e = job.e_of(r);
        bit written;
        byte expected_bytes[$];
        if (job.soft_key[r] < 0) continue;
        written = mz_soft_map::record_written(job.soft_key[r]);
        if (as_model && !passed(written))
          fail($sformatf("%s CB %0d: no CB status record seen at the port", job.describe(), r));
        if (written && job.exp_soft.size() >= offset + e) begin
          expected_bytes = job.exp_soft[offset:offset+e-1];
          compare_bytes($sformatf("%s CB %0d soft output", job.name, r), job.in_addr() + offset,
                        expected_bytes, "soft output");
          soft_blocks_compared++;
          foreach (expected_bytes[i])
            if (expected_bytes[i] == limit || expected_bytes[i] == -limit) soft_saturated++;
          if (!as_model) begin
            expected_bytes = job.exp_cbs[16*r:16*r+15];
            compare_bytes($sformatf("%s CB %0d status", job.name, r), job.cbs_addr() + 16 * r,
                          expected_bytes, "CB status");
          end
        end else if (!written) begin
          expected_bytes = job.soft_before[offset:offset+e-1];
          compare_bytes($sformatf("%s CB %0d soft area (no record)", job.name, r),
                        job.in_addr() + offset, expected_bytes, "soft output kept");
          expected_bytes = job.cbs_before[16*r:16*r+15];
          compare_bytes($sformatf("%s CB %0d status slot (no record)", job.name, r),
                        job.cbs_addr() + 16 * r, expected_bytes, "CB status kept");
          soft_blocks_kept++;
        end
      end
    endfunction

    // A HARQ_KEEP job leaves the area as the last write-back left it, once no write-back to it is
    // out
    function void check_keep(mz_job job);
      longint unsigned area = job.harq_addr();
      int mismatches = 0;
      for (int q = 0; q < 8; q++)
        for (int i = 0; i < expected[q].size(); i++)
          if (expected[q][i].op() == 0 && expected[q][i].harq_en() && !expected[q][i].harq_keep() &&
              expected[q][i].harq_addr() == area)
            return;
      if (shadow_undefined.exists(area)) return;
      for (int i = 0; i < job.cbs() * job.stride(); i++) begin
        if (ddr.write_injected(area + i) || !shadow.exists(area + i)) continue;
        if (!passed(ddr.read_byte(area + i) === shadow[area+i]) && mismatches++ < 4)
          fail($sformatf("%s HARQ byte %0d at %h changed to %h, stored %h", job.describe(), i,
                         area + i, ddr.read_byte(area + i), shadow[area+i]));
      end
      keep_areas_checked++;
    endfunction

    // COMPLETIONS
    function void compare_bytes(string what, longint unsigned addr, ref byte expected_bytes[$],
                                input string kind = "other");
      int mismatches = 0;
      foreach (expected_bytes[i]) begin
        byte seen;
        if (ddr.write_injected(addr + i)) continue;
        seen = ddr.read_byte(addr + i);
        check_count++;
        bytes_compared[kind]++;
        if (seen !== expected_bytes[i]) begin
          if (mismatches < 8)
            fail($sformatf("%s byte %0d at %h: %h, expected %h", what, i, addr + i, seen,
                           expected_bytes[i]));
          mismatches++;
        end
      end
      if (mismatches >= 8) fail($sformatf("%s: %0d bytes differ", what, mismatches));
    endfunction

    function string record_text(logic [511:0] record);
      return $sformatf(
          "status %0d tag %0d cookie %h index %0d queue %0d desc_err %0d cbs %0d passed %0d iter %0d crc_ok %0b flags %b crc %h iter_sum %0d cbg_ctx_err %0b cbg_ack %h",
          record[MZ_C_STATUS+:8], record[MZ_C_TAG+:8], record[MZ_C_COOKIE+:16],
          record[MZ_C_SQ_INDEX+:16], record[MZ_C_QUEUE+:3], record[MZ_C_DESC_ERR+:8],
          record[MZ_C_NUM_CB+:8], record[MZ_C_CB_PASSED+:8], record[MZ_C_MAX_ITER+:8],
          record[MZ_C_TB_CRC_OK], record[MZ_C_DATA_WR_ERR:MZ_C_HARQ_RD_ERR],
          record[MZ_C_TB_CRC+:24], record[MZ_C_ITER_SUM+:32], record[MZ_C_CBG_CTX_ERR],
          record[MZ_C_CBG_ACK+:8]);
    endfunction

    function void check_record(int q, logic [511:0] record);
      mz_job job;
      bit as_model;
      bit as_abort;
      logic [511:0] aborted;
      records_seen++;
      if (expected[q].size() == 0) begin
        fail($sformatf("queue %0d: record with no job outstanding: %s", q, record_text(record)));
        return;
      end
      job = expected[q].pop_front();
      job.done = 1;
      job.done_cycle = cycle;
      job.seen_cpl = record;
      aborted = short_record(job, MZ_ST_ABORTED);
      as_model = (record & job.cpl_mask) === (job.exp_cpl & job.cpl_mask);
      as_abort = record === aborted;
      case (job.outcome)
        OUTCOME_MODEL: check(as_model, $sformatf("%s record\n  seen     %s\n  expected %s",
                                                 job.describe(), record_text(record),
                                                 record_text(job.exp_cpl)));
        OUTCOME_MODEL_OR_ABORT:
        check(as_abort || (as_model && !aborted_seen[q]), $sformatf(
              "%s record (model or aborted)\n  seen     %s\n  expected %s\n  or       %s",
              job.describe(), record_text(record), record_text(job.exp_cpl),
              record_text(aborted)));
        OUTCOME_ABORT:
        check(as_abort, $sformatf("%s record (aborted)\n  seen     %s\n  expected %s",
                                  job.describe(), record_text(record), record_text(aborted)));
        default: fail($sformatf("%s record seen, but its write should have failed", job.describe()));
      endcase
      if (as_abort) aborted_seen[q] = 1;
      if (job.op() == 0 && job.cbg_en() && (as_model || as_abort))
        check_context(job, as_abort, cq_base[q] + 64 * cq_head[q]);
      if (job.op() == 0 && job.cbg_en()) ddr.release_kept(job.name);
      if (job.op() == 0 && job.exp_desc_err == 0 && job.soft_en() && (as_model || as_abort))
        check_soft(job, as_model);
      if (job.op() == 0 && job.exp_desc_err == 0 && job.harq_keep() && (as_model || as_abort))
        check_keep(job);
      if (as_model && job.exp_desc_err == 0 && job.op() == 1 && !job.in_rd_err)
        compare_bytes({job.name, " encoder output"}, job.out_addr(), job.exp_out, "encoder output");
      if (!as_model || job.exp_desc_err != 0 || job.op() != 0) return;

      // Data of a job with the model's record
      if (job.cbg_en()) begin
        check_cbg_data(job);
        return;
      end
      compare_bytes({job.name, " transport block"}, job.out_addr(), job.exp_tb, "transport block");
      compare_bytes({job.name, " CB status"}, job.cbs_addr(), job.exp_cbs, "CB status");
      if (job.exp_harq.size() != 0 && harq_writer[job.harq_addr()] == job)
        compare_bytes({job.name, " HARQ write-back"}, job.harq_addr(), job.exp_harq, "HARQ");
      for (int r = 0; r < job.exp_num_cbs; r++) begin
        cbs_decoded++;
        if (!job.exp_cbs[16*r][MZ_S_PASS]) cbs_failed++;
      end
    endfunction

    task service_queue(int q);
      bit [31:0] tail;
      bit [31:0] status;
      qread(q, MZ_RQ_CQ_TAIL, tail);
      if (!vif.rst_n) return;
      if (tail == cq_head[q]) begin
        qread(q, MZ_RQ_STATUS, status);
        if (status[MZ_QSTATUS_HALTED]) begin
          if (!halted[q]) note($sformatf("queue %0d halted, error code %0d", q, status[15:8]));
          halted[q] = 1;
          service_on[q] = 0;
        end else begin
          fail($sformatf("queue %0d: interrupt with CQ_TAIL = CQ_HEAD = %0d and the queue not halted",
                         q, tail));
        end
        return;
      end
      check(tail < cq_size[q], $sformatf("queue %0d: CQ_TAIL %0d beyond the ring", q, tail));
      while (cq_head[q] != tail && tail < cq_size[q]) begin
        logic [511:0] record;
        for (int i = 0; i < 64; i++)
        record[8*i+:8] = ddr.read_byte(cq_base[q] + 64 * cq_head[q] + i);
        check_record(q, record);
        cq_head[q] = (cq_head[q] + 1) % cq_size[q];
      end
      qwrite(q, MZ_RQ_CQ_HEAD, cq_head[q]);
    endtask

    // Interrupt service: one pass over the queues whose line is high
    task service();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) continue;
        for (int q = 0; q < 8; q++) begin
          if (service_on[q] && vif.irq[q] === 1'b1) begin
            service_queue(q);
            repeat (4) @(posedge vif.clk);
          end
        end
      end
    endtask

    function int outstanding_jobs();
      int count = 0;
      for (int q = 0; q < 8; q++)
      for (int i = 0; i < expected[q].size(); i++)
      if (expected[q][i].outcome != OUTCOME_HALT) count++;
      return count;
    endfunction
  endclass

endpackage
