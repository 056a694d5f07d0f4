// Top-level tests of ring base writes and of the read depth under slow memory

`ifndef MZ_LOOPBACK

// RING BASE MONITOR
// A ring whose base write was taken is retired from that cycle. A descriptor fetch or a write
// into a retired ring after it is a use of the old base.
typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned retired;
  int queue;
  bit submission;
} retired_ring_t;

retired_ring_t retired_rings[$];
int old_base_uses;
int watched_queue;
bit ring_watching;
bit aw_is_record[$];  // every AW in issue order, for the W channel
int aw_beats[$];
int w_ahead;  // W beats taken before their AW
bit b_is_record[$];  // AWs of the watched queue's ID, for its B responses
bit ar_is_fetch[$];  // ID-0 reads, for their last beats
longint unsigned record_aw_cycle;
longint unsigned record_w_cycle;
longint unsigned record_b_cycle;
longint unsigned fetch_done_cycle;

function automatic bit in_ring(longint unsigned addr, longint unsigned base, int size);
  return size > 1 && addr >= base && addr < base + 64 * size;
endfunction

function automatic void retire_ring(int q, bit submission, longint unsigned when);
  retired_ring_t ring;
  ring.lo = submission ? host.sq_base[q] : host.cq_base[q];
  ring.hi = ring.lo + 64 * (submission ? host.sq_size[q] : host.cq_size[q]);
  ring.retired = when;
  ring.queue = q;
  ring.submission = submission;
  retired_rings.push_back(ring);
endfunction

task automatic ring_monitor(int q);
  watched_queue = q;
  if (ring_watching) return;
  ring_watching = 1;
  old_base_uses = 0;
  fork
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        if (axi.arid == MZ_RID_DESC) begin
          foreach (retired_rings[i])
          if (retired_rings[i].submission && axi.araddr >= retired_rings[i].lo &&
              axi.araddr < retired_rings[i].hi && cycle > retired_rings[i].retired) begin
            old_base_uses++;
            fail($sformatf("queue %0d: descriptor fetch at %h in the ring retired in cycle %0d",
                           retired_rings[i].queue, axi.araddr, retired_rings[i].retired));
          end
          ar_is_fetch.push_back(in_ring(axi.araddr, host.sq_base[watched_queue],
                                        host.sq_size[watched_queue]));
        end
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1 &&
          axi.rid == MZ_RID_DESC && ar_is_fetch.size() != 0)
        if (ar_is_fetch.pop_front()) fetch_done_cycle = cycle;
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        bit record = axi.awid == 4'(watched_queue) &&
            in_ring(axi.awaddr, host.cq_base[watched_queue], host.cq_size[watched_queue]);
        foreach (retired_rings[i])
        if (!retired_rings[i].submission && axi.awaddr >= retired_rings[i].lo &&
            axi.awaddr < retired_rings[i].hi && cycle > retired_rings[i].retired) begin
          old_base_uses++;
          fail($sformatf("queue %0d: record written at %h in the ring retired in cycle %0d",
                         retired_rings[i].queue, axi.awaddr, retired_rings[i].retired));
        end
        if (record) record_aw_cycle = cycle;
        aw_is_record.push_back(record);
        aw_beats.push_back(int'(axi.awlen) + 1);
        while (w_ahead > 0 && aw_beats.size() != 0) begin
          w_ahead--;
          aw_beats[0]--;
          if (aw_beats[0] == 0) begin
            void'(aw_beats.pop_front());
            if (aw_is_record.pop_front()) record_w_cycle = cycle;
          end
        end
        if (axi.awid == 4'(watched_queue)) b_is_record.push_back(record);
      end
      if (axi.wvalid === 1'b1 && axi.wready === 1'b1 && aw_beats.size() == 0) w_ahead++;
      else if (axi.wvalid === 1'b1 && axi.wready === 1'b1) begin
        aw_beats[0]--;
        if (aw_beats[0] == 0) begin
          void'(aw_beats.pop_front());
          if (aw_is_record.pop_front()) record_w_cycle = cycle;
        end
      end
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bid == 4'(watched_queue) &&
          b_is_record.size() != 0)
        if (b_is_record.pop_front()) record_b_cycle = cycle;
    end
  join_none
endtask

// A register write that may be refused: its response, and the cycle in which both its address
// and its data had been taken
task automatic write_with_response(bit [11:0] addr, bit [31:0] data, output bit [1:0] response,
                                   output longint unsigned taken);
  bit aw_done = 0;
  bit w_done = 0;
  int waited = 0;
  host.bus.get();
  response = 2'b11;
  taken = 0;
  axil.awvalid <= 1'b1;
  axil.awaddr <= addr;
  axil.awprot <= 3'b000;
  axil.wvalid <= 1'b1;
  axil.wdata <= data;
  axil.wstrb <= 4'hF;
  axil.bready <= 1'b1;
  forever begin
    @(posedge clk);
    waited++;
    if (axil.awvalid === 1'b1 && axil.awready === 1'b1) begin
      aw_done = 1;
      axil.awvalid <= 1'b0;
    end
    if (axil.wvalid === 1'b1 && axil.wready === 1'b1) begin
      w_done = 1;
      axil.wvalid <= 1'b0;
    end
    if (aw_done && w_done && taken == 0) taken = cycle;
    if (axil.bvalid === 1'b1 && axil.bready === 1'b1) begin
      check(aw_done && w_done, $sformatf("register write %h answered before its address and data",
                                        addr));
      response = axil.bresp;
      axil.bready <= 1'b0;
      break;
    end
    if (waited > 2000) begin
      fail($sformatf("register write %h not answered", addr));
      host.drive_idle();
      break;
    end
  end
  host.bus.put();
endtask

// New value of a base register: LO points at a fresh ring, HI moves the ring up by 4 GB
function automatic bit [31:0] next_base(int q, bit [11:0] offset);
  case (offset)
    MZ_RQ_SQ_BASE_LO: return 32'(alloc(64 * host.sq_size[q]));
    MZ_RQ_CQ_BASE_LO: return 32'(alloc(64 * host.cq_size[q]));
    MZ_RQ_SQ_BASE_HI: return host.sq_base[q][63:32] + 1;
    default: return host.cq_base[q][63:32] + 1;
  endcase
endfunction

function automatic string base_name(bit [11:0] offset);
  case (offset)
    MZ_RQ_SQ_BASE_LO: return "SQ_BASE_LO";
    MZ_RQ_SQ_BASE_HI: return "SQ_BASE_HI";
    MZ_RQ_CQ_BASE_LO: return "CQ_BASE_LO";
    default: return "CQ_BASE_HI";
  endcase
endfunction

// The host follows a taken write: the old ring retires, the new one is allowed in memory
function automatic void follow_base(int q, bit [11:0] offset, bit [31:0] value,
                                    longint unsigned taken);
  bit submission = offset == MZ_RQ_SQ_BASE_LO || offset == MZ_RQ_SQ_BASE_HI;
  retire_ring(q, submission, taken);
  case (offset)
    MZ_RQ_SQ_BASE_LO: host.sq_base[q][31:0] = value;
    MZ_RQ_SQ_BASE_HI: host.sq_base[q][63:32] = value;
    MZ_RQ_CQ_BASE_LO: host.cq_base[q][31:0] = value;
    default: host.cq_base[q][63:32] = value;
  endcase
  if (submission) ddr.allow_read(host.sq_base[q], 64 * host.sq_size[q], $sformatf("SQ %0d", q));
  else ddr.allow_write(host.cq_base[q], 64 * host.cq_size[q], $sformatf("CQ %0d", q));
endfunction

// A write that must be refused: SLVERR, and the register reads back its old value
task automatic expect_refused(int q, bit [11:0] offset, string state);
  bit [1:0] response;
  longint unsigned taken;
  bit [31:0] previous;
  bit [31:0] after;
  host.qread(q, offset, previous);
  write_with_response(host.qreg(q, offset), next_base(q, offset), response, taken);
  host.qread(q, offset, after);
  check(response == 2'b10, $sformatf("queue %0d %s: %s write answered %0d, not SLVERR", q, state,
                                     base_name(offset), response));
  check(after == previous, $sformatf("queue %0d %s: %s changed from %h to %h by a refused write", q,
                                   state, base_name(offset), previous, after));
endtask

// A write that must be taken: OKAY, and the register reads back the new value
task automatic expect_taken(int q, bit [11:0] offset, string state);
  bit [1:0] response;
  longint unsigned taken;
  bit [31:0] value = next_base(q, offset);
  bit [31:0] after;
  write_with_response(host.qreg(q, offset), value, response, taken);
  host.qread(q, offset, after);
  check(response == 2'b00, $sformatf("queue %0d %s: %s write answered %0d, not OKAY", q, state,
                                     base_name(offset), response));
  check(after == value, $sformatf("queue %0d %s: %s reads %h after a write of %h", q, state,
                                  base_name(offset), after, value));
  if (response == 2'b00) follow_base(q, offset, value, taken);
endtask

task automatic all_refused(int q, string state);
  bit [11:0] offsets[4] = '{MZ_RQ_SQ_BASE_LO, MZ_RQ_SQ_BASE_HI, MZ_RQ_CQ_BASE_LO, MZ_RQ_CQ_BASE_HI};
  foreach (offsets[i]) expect_refused(q, offsets[i], state);
endtask

// A failed record is not written again: its job left the table with it, and the records behind it
// go to the same slot once the queue is enabled
function automatic void lose_record(int q, mz_job job);
  check(host.expected[q].size() != 0 && host.expected[q][0] == job, $sformatf(
        "queue %0d: %s is not the oldest job waiting for its record", q, job.describe()));
  job.outcome = OUTCOME_HALT;
  void'(host.expected[q].pop_front());
endfunction

// Setting ENABLE clears HALTED and drops the interrupt, and only then does the host serve the queue
// again, so that it never reads a halted queue with no record as a fault
task automatic resume(int q);
  set_queue_enable(q, 1);
  wait_cycles(20);
  host.halted[q] = 0;
  host.service_on[q] = 1;
endtask

task automatic wait_until(ref longint unsigned mark, input longint unsigned after, input int limit,
                          input string what);
  int waited = 0;
  while (mark <= after && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (mark <= after) begin
    fail($sformatf("%s not seen after %0d cycles", what, limit));
    report();
  end
endtask

// Writes refused while enabled, while busy and halted, and taken while disabled and idle. Then a
// write placed at each cycle from the AW of a job's record to past the fall of BUSY, on a queue
// whose only job is that one, with the job retried for every cycle. Every write is either refused
// and the register unchanged, or taken after the record's response with every later fetch and
// record on the new ring.
task automatic test_ring_base();
  bit [11:0] offsets[4] = '{MZ_RQ_SQ_BASE_LO, MZ_RQ_SQ_BASE_HI, MZ_RQ_CQ_BASE_LO, MZ_RQ_CQ_BASE_HI};
  int sweep = 48;
  int q = 3;
  int refused = 0;
  int taken_count = 0;
  int taken_min = -1;
  int refused_max = -1;
  bit [31:0] data;
  mz_job job;
  mz_job behind;
  void'($value$plusargs("SWEEP=%d", sweep));
  retired_rings.delete();

  // Enabled and idle
  setup_queue(q, 8, 8);
  ring_monitor(q);
  expect_reg(host.qreg(q, MZ_RQ_STATUS), 32'h5, 0, "Q_STATUS of an idle queue");
  all_refused(q, "enabled and idle");

  // Enabled and busy
  job = encode_job("busy", 1, 50520, 2, 6 * 9000, 0);
  run_encode(job, q);
  poll(host.qreg(q, MZ_RQ_STATUS), 32'h4, 32'h4, 20000, data);
  all_refused(q, "enabled and busy");
  expect_reg(host.qreg(q, MZ_RQ_STATUS), 32'h4, 32'h4, "BUSY after the refused writes");
  wait_done(job);

  // Busy and halted: the first record write fails, and the job behind it keeps the queue busy
  check_counters_at_end = 0;
  host.service_on[q] = 0;
  job = encode_job("failed record", 2, 1512, 4, 2400, 2);
  behind = encode_job("behind the failed record", 2, 504, 2, 1200, 1);
  ddr.inject(host.cq_base[q] + 64 * host.cq_head[q], 64, 1, 1, "record with a job behind");
  run_encode(job, q, 0);
  run_encode(behind, q);
  poll(host.qreg(q, MZ_RQ_STATUS), 32'hFF05, 32'h0205, 100000, data);
  all_refused(q, "enabled, busy and halted");
  set_queue_enable(q, 0);
  expect_reg(host.qreg(q, MZ_RQ_STATUS), 32'hFF05, 32'h0205, "Q_STATUS once disabled");
  all_refused(q, "disabled, busy and halted");
  check(ddr.injection_hits("record with a job behind") == 1, "the record write error did not hit");
  lose_record(q, job);
  resume(q);
  wait_done(behind);

  // Halted with no job left: disabled, the writes are taken
  host.service_on[q] = 0;
  job = encode_job("failed record alone", 2, 288, 2, 600, 0);
  ddr.inject(host.cq_base[q] + 64 * host.cq_head[q], 64, 1, 1, "record alone");
  run_encode(job, q);
  poll(host.qreg(q, MZ_RQ_STATUS), 32'hFF05, 32'h0201, 100000, data);
  all_refused(q, "enabled, halted and idle");
  set_queue_enable(q, 0);
  expect_taken(q, MZ_RQ_SQ_BASE_LO, "disabled, halted and idle");
  expect_taken(q, MZ_RQ_CQ_BASE_HI, "disabled, halted and idle");
  check(ddr.injection_hits("record alone") == 1, "the record write error did not hit");
  lose_record(q, job);
  resume(q);
  job = encode_job("after the halt", 2, 504, 2, 1200, 3);
  run_encode(job, q);
  wait_done(job);

  // Disabled and idle, then jobs on the new rings
  set_queue_enable(q, 0);
  poll(host.qreg(q, MZ_RQ_STATUS), 32'h5, 0, 20000, data);
  foreach (offsets[i]) expect_taken(q, offsets[i], "disabled and idle");
  set_queue_enable(q, 1);
  job = encode_job("new rings", 2, 504, 2, 1200, 1);
  run_encode(job, q);
  wait_done(job);

  // SWEEP
  // Fixed latency, so that every retry of the job places its record alike
  ddr.fixed_latency = 1;
  ddr.fixed_rd_lat = 40;
  ddr.fixed_wr_lat = 12;
  host.service_on[q] = 0;
  for (int k = 0; k <= sweep; k++) begin
    bit [11:0] offset = offsets[k%4];
    bit [31:0] previous;
    bit [31:0] value;
    bit [31:0] after;
    bit [1:0] response;
    longint unsigned start;
    longint unsigned disabled_at;
    longint unsigned taken;
    int from_aw;
    int from_b;

    set_queue_enable(q, 1);
    host.qread(q, offset, previous);
    start = cycle;
    job = encode_job($sformatf("sweep %0d", k), 2, 288, 2, 600, k % 4);
    run_encode(job, q);
    wait_until(fetch_done_cycle, start, 20000, $sformatf("sweep %0d: descriptor fetch", k));
    set_queue_enable(q, 0);
    disabled_at = cycle;
    wait_until(record_aw_cycle, start, 100000, $sformatf("sweep %0d: record", k));
    check(disabled_at < record_aw_cycle, $sformatf(
          "sweep %0d: the record was issued before ENABLE was cleared", k));
    while (cycle < record_aw_cycle + k) @(posedge clk);
    value = next_base(q, offset);
    write_with_response(host.qreg(q, offset), value, response, taken);
    wait_until(record_b_cycle, start, 20000, $sformatf("sweep %0d: record response", k));
    host.qread(q, offset, after);
    from_aw = int'(taken - record_aw_cycle);
    from_b = int'(taken) - int'(record_b_cycle);
    $display("RING BASE: sweep %0d, %s written %0d cycles after the record's AW, %0d after its WLAST, %0d after its B: %s",
             k, base_name(offset), from_aw, int'(taken) - int'(record_w_cycle), from_b,
             response == 2'b00 ? "taken" : response == 2'b10 ? "refused" : "bad response");
    if (response == 2'b10) begin
      refused++;
      if (from_b > refused_max) refused_max = from_b;
      check(after == previous, $sformatf("sweep %0d: %s changed from %h to %h by a refused write",
                                       k, base_name(offset), previous, after));
    end else if (response == 2'b00) begin
      taken_count++;
      if (taken_min < 0 || from_b < taken_min) taken_min = from_b;
      check(after == value, $sformatf("sweep %0d: %s reads %h after a taken write of %h", k,
                                      base_name(offset), after, value));
      check(taken >= record_b_cycle, $sformatf(
            "sweep %0d: %s write taken %0d cycles before the record's response, with the job in the table",
            k, base_name(offset), record_b_cycle - taken));
    end else begin
      fail($sformatf("sweep %0d: %s write answered %0d", k, base_name(offset), response));
    end

    // The record is read from the ring it was written to, before the host follows the write
    poll(host.qreg(q, MZ_RQ_CQ_TAIL), '1, (host.cq_head[q] + 1) % host.cq_size[q], 20000, data);
    host.service_queue(q);
    check(job.done, $sformatf("sweep %0d: no record for the job", k));
    if (response == 2'b00) follow_base(q, offset, value, taken);
  end

  // The last ring written is used once more
  ddr.fixed_latency = 0;
  host.service_on[q] = 1;
  set_queue_enable(q, 1);
  job = encode_job("after the sweep", 1, 3824, 4, 8000, 3);
  run_encode(job, q);
  wait_done(job);

  $display("RING BASE: %0d writes refused and %0d taken over the sweep of %0d cycles; refused up to %0d cycles after the record's B, taken from %0d",
           refused, taken_count, sweep + 1, refused_max, taken_min);
  $display("RING BASE: %0d rings retired, %0d uses of a retired ring", retired_rings.size(),
           old_base_uses);
  check(refused > 0 && taken_count > 0, "the sweep did not see both a refused and a taken write");
endtask

// READ DEPTH
// An input of two beats across a 4 KB boundary, so that its block is read in two bursts
function automatic mz_job straddling_encode(string name, int queue);
  mz_job job = encode_job(name, 2, 1024, 2, 2400, 0);
  longint unsigned area = alloc(8192);
  place_encode(job, queue);
  job.set_field(MZ_D_IN_ADDR, 64, (area >> 12 << 12) + 4096 - 64);
  return job;
endfunction

// A read latency that every burst gets until the next call
function automatic void set_read_latency(int cycles);
  ddr.rd_lat_min = cycles;
  ddr.rd_lat_max = cycles;
endfunction

// Every read client is driven to its cap while the other two are at theirs, and the depth reached
// must be the sum of the caps, which the checker holds. Read latency is fixed and set per phase, so
// that the peaks overlap whatever the seed:
// - the descriptors of a HARQ job (queue 1) and an encode job (queue 2) come back in 40 cycles
// - the encode job's input read takes 2,500 cycles, which holds its block in the loader
// - with reads of 1,000 cycles, four queue-0 encode jobs fill the loader's FIFO, small decode
//   jobs on queues 3 to 6 keep the fetch FIFO full, and the HARQ job's packet starts its prefetch
// The HARQ buffer starts 16 beats into a page, so that every other request of 32 beats splits.
// Its block is 396 beats, and the last request, of 12, issues with 256 beats in flight, which then
// span nine requests and four 4 KB boundaries. That needs the walk to keep the prefetch FIFO
// nearly empty, so read data is given on a quarter of the cycles while the stored values return.
task automatic test_reads_max();
  int caps[3] = '{4, 13, 10};  // fetch FIFO, prefetch FIFO over 32-beat requests, loader blocks
  string names[3] = '{"descriptor", "HARQ", "encoder input"};
  int depth = caps[0] + caps[1] + caps[2];
  int reads_out;
  int id_out[3];
  int id_max[3];
  int max_seen;
  int max_mix[3];
  int fetches_back;
  int waited;
  longint unsigned max_cycle;
  longint unsigned at_depth;
  longint unsigned together;
  longint unsigned at_limit;
  longint unsigned area;
  bit watching;
  mz_job first;
  mz_job retx;
  mz_job decode[$];

  ddr.ar_ready_pct = 100;
  ddr.r_valid_pct = 100;
  set_read_latency(40);
  dl_start();
  for (int q = 0; q < 7; q++) setup_queue(q, 16, 16);

  reads_out = 0;
  max_seen = 0;
  fetches_back = 0;
  max_cycle = 0;
  at_depth = 0;
  together = 0;
  at_limit = 0;
  foreach (id_out[i]) begin
    id_out[i] = 0;
    id_max[i] = 0;
    max_mix[i] = 0;
  end
  watching = 1;
  fork
    while (watching) begin
      @(posedge clk);
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        reads_out++;
        if (axi.arid < 3) id_out[axi.arid]++;
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1) begin
        reads_out--;
        if (axi.rid < 3) id_out[axi.rid]--;
        if (axi.rid == MZ_RID_DESC) fetches_back++;
      end
      foreach (id_out[i]) if (id_out[i] > id_max[i]) id_max[i] = id_out[i];
      if (reads_out > max_seen) begin
        max_seen = reads_out;
        max_mix = id_out;
        max_cycle = cycle;
      end
      if (id_out[0] > 0 && id_out[1] > 0 && id_out[2] > 0) together++;
      if (reads_out == depth) at_depth++;
      if (reads_out == MZ_MAX_RD_OUTSTANDING) at_limit++;
    end
  join_none

  // JOBS
  first = load("top_full_rv2", 0);
  place(first, 1);
  area = alloc(first.stride() + 8192);
  first.set_field(MZ_D_HARQ_ADDR, 64, ((area + 4095) >> 12 << 12) + 64 * 16);
  preload(first);
  retx = load("top_full_rv2", 1);
  place(retx, 1);
  share_harq(retx, first);
  host.submit(retx, 0);
  host.submit(straddling_encode("held block", 2), 0);
  for (int n = 0; n < 4; n++)
  host.submit(straddling_encode($sformatf("queue-0 block %0d", n), 0), 0);
  for (int q = 3; q < 7; q++)
  for (int n = 0; n < 2; n++) begin
    mz_job job = load("top_small", 0);
    place(job, q);
    host.submit(job, 0);
    decode.push_back(job);
  end

  // HELD BLOCK
  host.doorbell(1);
  host.doorbell(2);
  for (waited = 0; fetches_back < 2 && waited < 20000; waited++) @(posedge clk);
  check(fetches_back >= 2, "the descriptors of queues 1 and 2 did not come back");
  set_read_latency(2500);
  for (waited = 0; id_out[MZ_RID_ENC] == 0 && waited < 20000; waited++) @(posedge clk);
  check(id_out[MZ_RID_ENC] != 0, "no input read for the encode job of queue 2");

  // PEAK
  set_read_latency(1000);
  ddr.r_valid_pct = 25;
  host.doorbell(0);
  for (int q = 3; q < 7; q++) host.doorbell(q);
  source.send(retx, 0, retx.packet_len.size());
  for (waited = 0; max_seen < depth && waited < 8000; waited++) @(posedge clk);

  // DRAIN
  set_read_latency(40);
  ddr.r_valid_pct = 100;
  foreach (decode[i]) source.send(decode[i], 0, decode[i].packet_len.size());
  wait_all();
  watching = 0;
  dl_finish();

  $display("READS MAX: at most %0d reads outstanding, in cycle %0d (%0d descriptor, %0d HARQ, %0d encoder input), %0d cycles at that depth",
           max_seen, max_cycle, max_mix[0], max_mix[1], max_mix[2], at_depth);
  $display("READS MAX: at most %0d descriptor, %0d HARQ and %0d encoder input reads outstanding alone, caps %0d, %0d and %0d",
           id_max[0], id_max[1], id_max[2], caps[0], caps[1], caps[2]);
  $display("READS MAX: %0d cycles with all three clients, %0d cycles at the limit of %0d",
           together, at_limit, MZ_MAX_RD_OUTSTANDING);
  foreach (caps[i])
  check(id_max[i] == caps[i], $sformatf("at most %0d %s reads outstanding, not the cap of %0d",
                                        id_max[i], names[i], caps[i]));
  check(max_seen == depth, $sformatf("at most %0d reads outstanding, not the sum of the caps, %0d",
                                     max_seen, depth));
  check(max_seen == ddr.max_reads_out, $sformatf(
        "%0d reads outstanding at most at the ports, %0d in the memory model", max_seen,
        ddr.max_reads_out));
  check(together > 0, "the three read clients never had reads outstanding together");
endtask

`endif

task automatic run_test_closure(string name, output bit found);
  found = 1;
  case (name)
`ifndef MZ_LOOPBACK
    "ring_base": test_ring_base();
    "reads_max": test_reads_max();
`endif
    default: found = 0;
  endcase
endtask
