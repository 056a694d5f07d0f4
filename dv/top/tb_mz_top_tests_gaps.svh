// Top-level tests of corner cases shown at the ports

`ifndef MZ_LOOPBACK

// HAZARD MONITOR
// A hazard entry opens at the DMA's hz handshake and closes when the ID-8 responses cover its
// bytes. Every HARQ read of a block (ARID 1) must wait for every entry that was open when the
// block's first read request reached the DMA and that overlaps the block's area.
typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned opened;
  longint unsigned closed;
  bit done;
} hazard_area_t;

typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned requested;
  int beats;
  longint unsigned issued;
  bit counted;
} hazard_read_t;

hazard_area_t hazard_areas[$];
hazard_read_t hazard_reads[$];
int hazard_burst_area[$];  // area of each ID-8 burst still due its response, in issue order
longint unsigned hazard_burst_bytes[$];
longint unsigned hazard_burst_lo[$];
bit hazard_watching;
int hazard_held;  // blocks requested while an overlapping entry was open, read after it closed
int hazard_early;  // bursts issued on the bytes of an entry open at their block's request, before it closed
int hazard_block_early;  // other bursts of such a block issued before that entry closed
int hazard_port_early;  // HARQ reads on the bytes of an ID-8 burst due its response
int hazard_partial;  // blocks requested while an open entry covered only part of their area
int hazard_two_areas;  // blocks requested while two or more open entries overlapped them
int hazard_unmatched;  // ID-8 bursts outside every open entry
int hazard_short_first;  // first requests shorter than their block's area

function automatic bit overlaps(longint unsigned lo_a, longint unsigned hi_a, longint unsigned lo_b,
                                longint unsigned hi_b);
  return lo_a < hi_b && lo_b < hi_a;
endfunction

function automatic bit open_at(hazard_area_t area, longint unsigned when);
  return area.opened <= when && (!area.done || area.closed > when);
endfunction

// End of the HARQ area of the block starting at lo, from the jobs posted
function automatic longint unsigned block_area_end(longint unsigned lo);
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    if (!job.harq_en()) continue;
    for (int r = 0; r < job.cbs(); r++)
    if (job.harq_addr() + r * job.stride() == lo) return lo + job.stride();
  end
  fail($sformatf("HARQ read request at %h is at the start of no block's area", lo));
  return lo + 64;
endfunction

task automatic hazard_monitor();
  hazard_areas.delete();
  hazard_reads.delete();
  hazard_burst_area.delete();
  hazard_burst_bytes.delete();
  hazard_burst_lo.delete();
  hazard_held = 0;
  hazard_early = 0;
  hazard_block_early = 0;
  hazard_port_early = 0;
  hazard_partial = 0;
  hazard_two_areas = 0;
  hazard_unmatched = 0;
  hazard_short_first = 0;
  hazard_watching = 1;
  fork
    while (hazard_watching) begin
      @(posedge clk);
      if (!rst_n) continue;

      // Entries open
      if (u_dut.u_dma.mz_dma_hz_valid_i === 1'b1 && u_dut.u_dma.mz_dma_hz_ready_o === 1'b1) begin
        hazard_area_t area;
        area.lo = u_dut.u_dma.mz_dma_hz_addr_i;
        area.hi = area.lo + u_dut.u_dma.mz_dma_hz_bytes_i;
        area.issued = 0;
        area.answered = 0;
        area.opened = cycle;
        area.closed = 0;
        area.done = 0;
        hazard_areas.push_back(area);
        note($sformatf("hazard entry %h to %h", area.lo, area.hi));
      end

      // First read requests of HARQ blocks
      if (u_dut.u_dma.mz_dma_rdreq_valid_i[1] === 1'b1 && u_dut.u_dma.mz_dma_rdreq_ready_o[1] === 1'b1 &&
          u_dut.u_dma.mz_dma_rdreq_first_i[1] === 1'b1) begin
        hazard_read_t request;
        request.lo = u_dut.u_dma.mz_dma_rdreq_addr_i[127:64];
        request.hi = block_area_end(request.lo);
        request.beats = u_dut.u_dma.mz_dma_rdreq_beats_i[31:16];
        if (request.lo + 64 * request.beats != request.hi) hazard_short_first++;
        request.requested = cycle;
        request.issued = 0;
        request.counted = 0;
        hazard_reads.push_back(request);
      end

      // Write-back bursts and their responses
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1 && axi.awid == MZ_WID_HARQ) begin
        longint unsigned lo = axi.awaddr;
        longint unsigned bytes = 64 * (longint'(axi.awlen) + 1);
        int owner = -1;
        foreach (hazard_areas[i])
        if (owner < 0 && !hazard_areas[i].done && lo >= hazard_areas[i].lo && lo + bytes <= hazard_areas[i].hi &&
            hazard_areas[i].issued < hazard_areas[i].hi - hazard_areas[i].lo)
          owner = i;
        if (owner < 0) begin
          hazard_unmatched++;
          fail($sformatf("HARQ write-back burst at %h of %0d bytes outside every open hazard entry", lo,
                         bytes));
        end else begin
          hazard_areas[owner].issued += bytes;
        end
        hazard_burst_area.push_back(owner);
        hazard_burst_bytes.push_back(bytes);
        hazard_burst_lo.push_back(lo);
      end
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bid == MZ_WID_HARQ &&
          hazard_burst_area.size() != 0) begin
        int owner = hazard_burst_area.pop_front();
        longint unsigned bytes = hazard_burst_bytes.pop_front();
        void'(hazard_burst_lo.pop_front());
        if (owner >= 0) begin
          hazard_areas[owner].answered += bytes;
          if (hazard_areas[owner].answered >= hazard_areas[owner].hi - hazard_areas[owner].lo) begin
            hazard_areas[owner].done = 1;
            hazard_areas[owner].closed = cycle;
          end
        end
      end

      // HARQ reads against the entries open at their request
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.arid == MZ_RID_HARQ) begin
        longint unsigned lo = axi.araddr;
        longint unsigned hi = lo + 64 * (longint'(axi.arlen) + 1);
        int owner = -1;

        // At the ports alone: no HARQ read on the bytes of a write-back burst still due its response
        foreach (hazard_burst_lo[i])
        if (overlaps(hazard_burst_lo[i], hazard_burst_lo[i] + hazard_burst_bytes[i], lo, hi)) begin
          hazard_port_early++;
          fail($sformatf("HARQ read %h to %h issued on the bytes of the write-back burst at %h, due its response",
                         lo, hi, hazard_burst_lo[i]));
        end
        foreach (hazard_reads[i])
        if (owner < 0 && lo >= hazard_reads[i].lo && hi <= hazard_reads[i].hi &&
            hazard_reads[i].issued < hazard_reads[i].hi - hazard_reads[i].lo)
          owner = i;
        if (owner >= 0) begin
          hazard_read_t request = hazard_reads[owner];
          int open_count = 0;
          int due_count = 0;
          bit partial = 0;
          longint unsigned last_close = 0;
          foreach (hazard_areas[i]) begin
            hazard_area_t area = hazard_areas[i];
            if (!overlaps(area.lo, area.hi, request.lo, request.hi) || !open_at(area, request.requested))
              continue;
            open_count++;
            if (area.lo < request.lo || area.hi > request.hi) partial = 1;
            if (area.done && area.closed > last_close) last_close = area.closed;
            if (area.done) continue;
            due_count++;

            // A burst on the entry's own bytes may read data older than the write-back
            if (overlaps(area.lo, area.hi, lo, hi)) begin
              hazard_early++;
              fail($sformatf(
                   "HARQ read %h to %h issued while the overlapping entry %h to %h, open at the block's first request in cycle %0d, has responses due",
                   lo, hi, area.lo, area.hi, request.requested));
            end else begin
              hazard_block_early++;
              fail($sformatf(
                   "HARQ read %h to %h of block area %h to %h issued while the entry %h to %h, open at the block's first request in cycle %0d, has responses due",
                   lo, hi, request.lo, request.hi, area.lo, area.hi, request.requested));
            end
          end
          if (!request.counted && open_count != 0) begin
            note($sformatf("HARQ block area %h to %h, first request of %0d beats in cycle %0d, %0d entries open then, %0d still due at its first burst, the others closed by cycle %0d",
                           request.lo, request.hi, request.beats, request.requested, open_count, due_count,
                           last_close));
            if (due_count == 0) hazard_held++;
            if (partial) hazard_partial++;
            if (open_count >= 2) hazard_two_areas++;
          end
          hazard_reads[owner].counted = 1;
          hazard_reads[owner].issued += hi - lo;
        end
      end
    end
  join_none
endtask

function automatic void hazard_report(bit need_partial);
  hazard_watching = 0;
  $display("HAZARD: %0d entries, %0d first reads (%0d shorter than their block's area), %0d held until every overlapping entry closed, %0d requested against part of an open area, %0d against two or more",
           hazard_areas.size(), hazard_reads.size(), hazard_short_first, hazard_held, hazard_partial,
           hazard_two_areas);
  $display("HAZARD: %0d read bursts issued on the bytes of an entry with responses due, %0d other bursts of such blocks, %0d on the bytes of a write burst due its response, %0d write-back bursts outside every entry",
           hazard_early, hazard_block_early, hazard_port_early, hazard_unmatched);
  check(hazard_port_early == 0, $sformatf("%0d HARQ reads on the bytes of a write-back burst due its response",
                                          hazard_port_early));
  check(hazard_held > 0, "no HARQ read was requested while an overlapping write-back was open");
  check(hazard_early == 0 && hazard_block_early == 0, $sformatf(
        "%0d HARQ read bursts issued on the bytes of an open write-back and %0d more of their blocks",
        hazard_early, hazard_block_early));
  if (need_partial) begin
    check(hazard_partial > 0, "no HARQ read was requested against part of an open area");
    check(hazard_two_areas > 0, "no HARQ read was requested against two open areas");
  end
endfunction

// Write responses of ID 8 held back, so that the next transmission's reads meet open entries
task automatic hold_write_back_responses();
  ddr.b_min_ids = 16'h0100;
  if (ddr.b_min_latency == 0) ddr.b_min_latency = 3000;
  note($sformatf("HARQ write responses held for at least %0d cycles", ddr.b_min_latency));
endtask

// rv 0, 2, 3 of one process and two transmissions of a two-block process, back to back
task automatic test_harq_hazard_hold();
  mz_job first;
  mz_job job;
  setup_queue(0);
  hold_write_back_responses();
  hazard_monitor();
  first = load("top_rv_chain", 0);
  place(first, 0);
  run_job(first);
  for (int t = 1; t < 3; t++) begin
    job = load("top_rv_chain", t);
    place(job, 0);
    share_harq(job, first);
    run_job(job);
  end
  first = load("top_c2_bg2", 0);
  place(first, 0);
  run_job(first);
  job = load("top_c2_bg2", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  wait_all();
  hazard_report(0);
  check(hazard_held >= 4, $sformatf("%0d of the 4 retransmitted blocks were held", hazard_held));
endtask

// The second transmission's buffer starts half a stride into the first one's, so its block 0
// reads the second half of one open area and the first half of the next
task automatic test_harq_hazard_shift();
  mz_job first;
  mz_job second;
  longint unsigned offset;
  longint unsigned span;
  byte expected[$];
  setup_queue(0);
  hold_write_back_responses();
  hazard_monitor();
  first = load("top_c2_bg2", 0);
  place(first, 0);
  second = load("top_c2_bg2", 1);
  place(second, 0);
  offset = longint'(first.stride() / 2) >> 6 << 6;
  check(first.cbs() == 2 && offset != 0, $sformatf("%s: %0d blocks, stride %0d", first.name,
                                                    first.cbs(), first.stride()));
  // The second area runs past the first by the offset, so the first is given room for both
  first.set_field(MZ_D_HARQ_ADDR, 64, alloc(offset + first.cbs() * first.stride()));
  second.set_field(MZ_D_HARQ_ADDR, 64, first.harq_addr() + offset);
  run_job(first);
  run_job(second);

  // The first buffer is partly overwritten before its record, so both are compared at the end
  host.harq_writer[first.harq_addr()] = second;
  wait_all();
  span = offset + second.cbs() * second.stride();
  for (longint unsigned i = 0; i < span; i++) expected.push_back(8'h00);
  foreach (first.exp_harq[i]) expected[i] = first.exp_harq[i];
  foreach (second.exp_harq[i]) expected[offset+i] = second.exp_harq[i];
  host.compare_bytes("overlapping HARQ buffers", first.harq_addr(), expected, "HARQ");
  hazard_report(1);
endtask

// ENGINE MONITOR
// Abort, iterations and result of every engine, read at the unit interfaces
int engine_starts[4];  // iteration starts of the block on the engine
bit engine_streamed[4];  // hard-bit stream started
longint unsigned abort_at[4];
bit abort_decoding[4];  // the abort reached a busy engine after an iteration start
longint unsigned result_at[4];
bit result_aborted[4];
int abort_queue;
bit engine_watching;

task automatic engine_monitor(int queue);
  abort_queue = queue;
  for (int e = 0; e < 4; e++) begin
    engine_starts[e] = 0;
    engine_streamed[e] = 0;
    abort_at[e] = 0;
    abort_decoding[e] = 0;
    result_at[e] = 0;
    result_aborted[e] = 0;
  end
  engine_watching = 1;
  fork
    while (engine_watching) begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        bit ours = u_dut.mz_dsp_eng_job[6*e+3+:3] == 3'(abort_queue);
        if (u_dut.mz_eng_busy[e] !== 1'b1) begin
          engine_starts[e] = 0;
          engine_streamed[e] = 0;
        end
        if (engine_iter_start[e] === 1'b1) engine_starts[e]++;
        if (u_dut.mz_eng_hb_valid[e] === 1'b1) engine_streamed[e] = 1;
        if (ours && u_dut.mz_dsp_eng_abort[e] === 1'b1 && u_dut.mz_eng_busy[e] === 1'b1 &&
            abort_at[e] == 0) begin
          abort_at[e] = cycle;
          abort_decoding[e] = engine_starts[e] > 0 && !engine_streamed[e];
          note($sformatf("abort reached engine %0d after %0d iteration starts of job %0d block %0d", e,
                         engine_starts[e], u_dut.mz_dsp_eng_job[6*e+:6], u_dut.mz_dsp_eng_cb[8*e+:8]));
        end
        if (abort_at[e] != 0 && result_at[e] == 0 && u_dut.mz_eng_res_valid[e] === 1'b1) begin
          result_at[e] = cycle;
          result_aborted[e] = u_dut.mz_eng_res_aborted[e];
        end
      end
    end
  join_none
endtask

function automatic int layer_bound();
  int bound = 0;
  if (!$value$plusargs("LAYER_SPAN=%d", bound)) fail("no +LAYER_SPAN bound given");
  return bound;
endfunction

// A job of queue 1 is aborted in its second iteration while queue 0 decodes a retransmission
task automatic test_abort_decode_seen();
  mz_job victim;
  mz_job retx;
  mz_job after;
  bit [31:0] data;
  int bound = layer_bound();
  int waited;
  int engine;
  setup_queue(0);
  setup_queue(1);
  retransmission("top_full_rv2", 0, 1, retx);
  victim = load("top_abort", 0);
  place(victim, 1);
  victim.outcome = OUTCOME_ABORT;
  engine_monitor(1);
  run_job(victim);
  run_job(retx);

  // Wait for the victim's block in its second iteration
  engine = -1;
  waited = 0;
  while (engine < 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
    for (int e = 0; e < NUM_ENGINES; e++)
    if (u_dut.mz_eng_busy[e] === 1'b1 && u_dut.mz_dsp_eng_job[6*e+3+:3] == 3'd1 && engine_starts[e] >= 2)
      engine = e;
  end
  check(engine >= 0, "the queue-1 block never reached its second iteration");
  note($sformatf("abort of queue 1 with its block on engine %0d", engine));
  set_queue_enable(1, 1, 1);
  wait_done(victim);
  wait_done(retx);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  engine_watching = 0;

  if (engine >= 0) begin
    check(abort_at[engine] != 0, $sformatf("the abort never reached engine %0d", engine));
    check(abort_decoding[engine], $sformatf("engine %0d was not decoding when the abort reached it",
                                            engine));
    check(result_at[engine] != 0 && result_aborted[engine], $sformatf(
          "engine %0d gave no aborted result (result at cycle %0d, aborted %0b)", engine,
          result_at[engine], result_aborted[engine]));
    $display("ABORT: engine %0d gave its aborted result %0d cycles after the abort, bound %0d (one layer)",
             engine, result_at[engine] - abort_at[engine], bound);
    check(result_at[engine] - abort_at[engine] <= bound, $sformatf(
          "aborted result %0d cycles after the abort, beyond one layer's %0d",
          result_at[engine] - abort_at[engine], bound));
  end

  restart_queue(1);
  after = load("top_c2_bg2", 0);
  place(after, 1);
  run_job(after);
  wait_done(after);
  check_counters_at_end = 0;
endtask

// A two-block job of queue 1 is aborted while RRC walks its first block
task automatic test_abort_walk_seen();
  mz_job victim;
  mz_job retx;
  mz_job after;
  bit [31:0] data;
  int waited;
  int walks;
  bit walking;
  bit walked_through;
  bit dropped;
  longint unsigned walk_start;
  longint unsigned abort_cycle;
  setup_queue(0);
  setup_queue(1);
  retransmission("top_full_rv2", 0, 1, retx);
  victim = load("top_abort_c2", 0);
  place(victim, 1);
  victim.outcome = OUTCOME_ABORT;
  engine_monitor(1);
  run_job(victim);
  run_job(retx);

  // Walk of the victim's first block
  waited = 0;
  while (victim.beats_sent == 0 && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  walking = 0;
  while (!walking && waited < 200000) begin
    @(posedge clk);
    waited++;
    if (u_dut.mz_rrc_walk_valid === 1'b1 && u_dut.mz_hcb_walk_ready === 1'b1 &&
        u_dut.mz_rrc_walk_prm[MZ_P_JOB+3+:3] == 3'd1) begin
      walking = 1;
      walk_start = cycle;
      note($sformatf("walk of job %0d block %0d started", u_dut.mz_rrc_walk_prm[MZ_P_JOB+:6],
                     u_dut.mz_rrc_walk_prm[MZ_P_CB+:8]));
    end
  end
  check(walking, "no walk of a queue-1 block started");
  wait_cycles(30);
  abort_cycle = 0;
  walked_through = 0;
  dropped = 0;
  fork
    begin
      set_queue_enable(1, 1, 1);
    end
    begin
      // The walk must still be running when the abort level reaches the units
      while (!walked_through && !dropped) begin
        @(posedge clk);
        if (abort_cycle == 0 && u_dut.mz_jfe_abort[1] === 1'b1) begin
          abort_cycle = cycle;
          check(walking, "the walk had ended before the abort reached the units");
          note($sformatf("abort reached the units %0d cycles into the walk", cycle - walk_start));
        end
        if (u_dut.mz_rrc_cb_done_valid === 1'b1) begin
          if (abort_cycle == 0) walking = 0;
          else begin
            walked_through = 1;
            note($sformatf("walk ended %0d cycles after the abort", cycle - abort_cycle));
          end
        end
        if (u_dut.mz_dsp_drop_valid === 1'b1 && u_dut.mz_dsp_drop_job[5:3] == 3'd1) dropped = 1;
      end
    end
  join
  check(walked_through, "the walk did not end after the abort");
  waited = 0;
  while (!dropped && waited < 20000) begin
    @(posedge clk);
    waited++;
    if (u_dut.mz_dsp_drop_valid === 1'b1 && u_dut.mz_dsp_drop_job[5:3] == 3'd1) dropped = 1;
  end
  check(dropped, "the walked block of the aborted queue was not released without decoding");
  wait_done(victim);
  wait_done(retx);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  engine_watching = 0;
  for (int e = 0; e < NUM_ENGINES; e++)
  check(abort_at[e] == 0, $sformatf("engine %0d took a block of the aborted queue", e));

  restart_queue(1);
  after = load("top_c2_bg2", 0);
  place(after, 1);
  run_job(after);
  wait_done(after);
  check_counters_at_end = 0;
endtask

`endif

task automatic run_test_gaps(string name, output bit found);
  found = 1;
  case (name)
`ifndef MZ_LOOPBACK
    "harq_hazard_hold": test_harq_hazard_hold();
    "harq_hazard_shift": test_harq_hazard_shift();
    "abort_decode_seen": test_abort_decode_seen();
    "abort_walk_seen": test_abort_walk_seen();
`endif
    default: found = 0;
  endcase
endtask
