// Top-level tests of a ring write on a queue halted by a fetch error and of an abort in the fallback

`ifndef MZ_LOOPBACK

// CQ_TAIL OF A HALTED QUEUE
// Cycle of the first record AW into a ring, for the window of a register write
// (cleared to watch for the next one)
longint unsigned corner_record_aw;
longint unsigned corner_record_addr;
bit corner_watching;

task automatic corner_record_monitor(int q);
  corner_record_aw = 0;
  corner_watching = 1;
  fork
    while (corner_watching) begin
      @(posedge clk);
      if (rst_n === 1'b1 && axi.awvalid === 1'b1 && axi.awready === 1'b1 && axi.awid == 4'(q) &&
          axi.awaddr >= host.cq_base[q] && axi.awaddr < host.cq_base[q] + 64 * host.cq_size[q] &&
          corner_record_aw == 0) begin
        corner_record_aw = cycle;
        corner_record_addr = axi.awaddr;
      end
    end
  join_none
endtask

function automatic logic [511:0] corner_slot(int q, int slot);
  logic [511:0] record;
  for (int i = 0; i < 64; i++) record[8*i+:8] = ddr.read_byte(host.cq_base[q] + 64 * slot + i);
  return record;
endfunction

// Slots of a ring other than those given that no longer hold the fill
function automatic int corner_changed(int q, byte fill, int keep_first, int keep_second);
  int changed = 0;
  for (int slot = 0; slot < host.cq_size[q]; slot++) begin
    if (slot == keep_first || slot == keep_second) continue;
    for (int i = 0; i < 64; i++)
    if (ddr.read_byte(host.cq_base[q] + 64 * slot + i) != fill) begin
      changed++;
      break;
    end
  end
  return changed;
endfunction

// A long decode job of queue q in its iterations, with the fetch of a job behind it failing
task automatic corner_halt_behind(int q, string injection, output mz_job long_job, output mz_job refused);
  bit [31:0] data;
  long_job = load("top_ed_long", 0);
  place(long_job, q);
  run_job(long_job);
  while (long_job.packets_sent != long_job.packet_len.size()) @(posedge clk);
  refused = load("top_small", 0);
  place(refused, q);
  ddr.inject(host.sq_base[q] + 64 * host.sq_tail[q], 64, 0, 1, injection);
  host.submit(refused);
  refused.exp_cpl = host.short_record(refused, MZ_ST_FETCH_ERR);
  refused.cpl_mask = '1;
  refused.exp_num_cbs = 0;
  refused.exp_tb.delete();
  refused.exp_cbs.delete();
  refused.exp_harq.delete();
  poll(host.qreg(q, MZ_RQ_STATUS), 32'hFF01, 32'h0101, 20000, data);
endtask

// A long decode job of queue 2 is in its iterations when the fetch of the job behind it fails.
// CQ_TAIL is written once while ENABLE is set, which must be ignored, and once with ENABLE
// cleared, which must be taken because the queue is halted. Both records must then land from the
// written position on, and the queue must stay halted with code 1 until it is enabled again. A
// job of queue 4 runs beside it.
task automatic test_cq_tail_halt();
  localparam int Q = 2;
  localparam int OTHER = 4;
  localparam int NEW_TAIL = 5;
  localparam byte FILL = 8'h5A;
  mz_job long_job;
  mz_job refused;
  mz_job beside;
  mz_job after;
  bit [31:0] data;
  longint unsigned written_at;
  setup_queue(Q, 8, 8);
  setup_queue(OTHER, 8, 8);
  host.service_on[Q] = 0;
  for (int i = 0; i < 64 * 8; i++) ddr.write_byte(host.cq_base[Q] + i, FILL);
  corner_record_monitor(Q);

  // Failed fetch behind a job in its iterations
  corner_halt_behind(Q, "descriptor behind a live job", long_job, refused);
  beside = load("top_c2_bg2", 0);
  place(beside, OTHER);
  run_job(beside);

  // Enabled: ignored
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF07, 32'h0105, "Q_STATUS halted by the fetch error with a job in flight");
  check(axil.irq[Q] === 1'b1, "no interrupt from the halted queue");
  host.qwrite(Q, MZ_RQ_CQ_TAIL, NEW_TAIL);
  expect_reg(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, 0, "CQ_TAIL after a write while enabled");

  // Disabled, halted and busy: taken
  set_queue_enable(Q, 0);
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF07, 32'h0105, "Q_STATUS once disabled");
  host.qwrite(Q, MZ_RQ_CQ_TAIL, NEW_TAIL);
  written_at = cycle;
  expect_reg(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, NEW_TAIL, "CQ_TAIL after a write while disabled and halted");
  check(corner_record_aw == 0,
        "the live job's record was issued before CQ_TAIL was written, so the window was missed");

  // Both records from the written position on
  poll(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, NEW_TAIL + 2, 200000, data);
  check(corner_record_aw > written_at, "no record issued after the CQ_TAIL write");
  $display("CQ TAIL HALT: CQ_TAIL written in cycle %0d, first record AW in cycle %0d", written_at,
           corner_record_aw);
  poll(host.qreg(Q, MZ_RQ_STATUS), 32'h4, 0, 2000, data);
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF07, 32'h0101, "Q_STATUS once both records are written");
  expect_reg(host.qreg(Q, MZ_RQ_CTRL), 32'h3, 0, "Q_CTRL of the disabled queue");
  expect_reg(MZ_R_ERR, 32'hFF, 1 << Q, "ERR queue-halted bits");
  check(corner_changed(Q, FILL, NEW_TAIL, NEW_TAIL + 1) == 0, $sformatf(
        "slots other than %0d and %0d written", NEW_TAIL, NEW_TAIL + 1));
  host.cq_head[Q] = NEW_TAIL;
  host.service_queue(Q);
  check(long_job.done && refused.done, "records of the live job and of the failed fetch not both read");
  check(ddr.injection_hits("descriptor behind a live job") == 1, "the descriptor read error did not hit");
  wait_cycles(32);
  check(axil.irq[Q] === 1'b1, "interrupt of the halted queue fell with CQ_HEAD at CQ_TAIL");

  // Restart past the failed entry
  host.qwrite(Q, MZ_RQ_SQ_HEAD, host.sq_tail[Q]);
  set_queue_enable(Q, 1);
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF01, 0, "Q_STATUS after the restart");
  wait_cycles(32);
  check(axil.irq[Q] === 1'b0, "interrupt still high after the restart with no record waiting");
  host.halted[Q] = 0;
  host.service_on[Q] = 1;
  after = load("top_small", 0);
  place(after, Q);
  run_job(after);
  wait_done(after);
  wait_done(beside);
  check(host.cq_head[Q] == (NEW_TAIL + 3) % host.cq_size[Q],
        $sformatf("record after the restart read up to slot %0d", host.cq_head[Q]));
  corner_watching = 0;
endtask

// The same halt, with CQ_TAIL written between the live job's record AW and its response. The write
// must be refused with SLVERR and leave CQ_TAIL alone, so that the record's response moves it one
// past the record. CQ_HEAD is then set two past the record's slot, so that the ring is full once
// that response lands and the fetch-error record is held. The retry, made once CQ_TAIL has moved,
// must be taken, and the fetch-error record must then land at the written slot with CQ_TAIL one
// past it.
task automatic test_cq_tail_flight();
  localparam int Q = 2;
  localparam int NEW_TAIL = 5;
  localparam byte FILL = 8'h5A;
  mz_job long_job;
  mz_job refused;
  bit [31:0] data;
  bit [1:0] response;
  longint unsigned taken;
  int first_slot;
  int held_head;
  bit b_due;
  int waited;
  longint unsigned written_at;
  longint unsigned first_aw;
  logic [511:0] first_record;
  logic [511:0] last_record;
  setup_queue(Q, 8, 8);
  host.service_on[Q] = 0;
  for (int i = 0; i < 64 * 8; i++) ddr.write_byte(host.cq_base[Q] + i, FILL);
  corner_record_monitor(Q);

  // Slow write responses keep the record's B due while CQ_TAIL is written
  ddr.fixed_latency = 1;
  ddr.fixed_wr_lat = 400;
  corner_halt_behind(Q, "descriptor behind a record in flight", long_job, refused);
  set_queue_enable(Q, 0);
  first_slot = host.cq_head[Q];
  held_head = (first_slot + 2) % host.cq_size[Q];
  waited = 0;
  while (corner_record_aw == 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  first_aw = corner_record_aw;

  // Written in the window: refused
  write_with_response(host.qreg(Q, MZ_RQ_CQ_TAIL), NEW_TAIL, response, written_at);
  b_due = ddr.last_b_addr[Q] != corner_record_addr || ddr.last_b_cycle[Q] < first_aw;
  $display("CQ TAIL FLIGHT: record AW at slot %0d in cycle %0d, CQ_TAIL written in cycle %0d, record response %s",
           (corner_record_addr - host.cq_base[Q]) / 64, first_aw, written_at,
           b_due ? "still due" : "already seen");
  check(first_aw != 0 && b_due, "CQ_TAIL not written between the record's AW and its response");
  check(corner_record_addr == host.cq_base[Q] + 64 * first_slot, $sformatf(
        "record AW at %h, not at slot %0d of CQ_TAIL", corner_record_addr, first_slot));
  check(response == 2'b10, $sformatf("CQ_TAIL write with a record out answered %0d, not SLVERR",
                                     response));
  corner_record_aw = 0;
  expect_reg(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, first_slot, "CQ_TAIL after the refused write");
  host.cq_head[Q] = held_head;
  host.qwrite(Q, MZ_RQ_CQ_HEAD, held_head);
  b_due = ddr.last_b_addr[Q] != corner_record_addr || ddr.last_b_cycle[Q] < first_aw;
  check(b_due, "the record's response came before CQ_HEAD was set to hold the next record");

  // Retried once the response has moved CQ_TAIL: taken
  poll(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, (first_slot + 1) % host.cq_size[Q], 20000, data);
  write_with_response(host.qreg(Q, MZ_RQ_CQ_TAIL), NEW_TAIL, response, taken);
  check(response == 2'b00, $sformatf("CQ_TAIL retry after the record's response answered %0d, not OKAY",
                                     response));
  check(corner_record_aw == 0, "the fetch-error record was issued before the retry, on a full ring");
  expect_reg(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, NEW_TAIL, "CQ_TAIL after the retry");
  $display("CQ TAIL FLIGHT: retry taken in cycle %0d", taken);

  // The fetch-error record at the written slot
  poll(host.qreg(Q, MZ_RQ_STATUS), 32'h4, 0, 20000, data);
  check(corner_record_aw > taken, "no record issued after the retry");
  check(corner_record_addr == host.cq_base[Q] + 64 * NEW_TAIL, $sformatf(
        "fetch-error record AW at %h, not at the written slot %0d", corner_record_addr, NEW_TAIL));
  expect_reg(host.qreg(Q, MZ_RQ_CQ_TAIL), '1, NEW_TAIL + 1, "CQ_TAIL once both records are written");
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF07, 32'h0101, "Q_STATUS once both records are written");
  check(corner_changed(Q, FILL, first_slot, NEW_TAIL) == 0, $sformatf(
        "slots other than %0d and %0d written", first_slot, NEW_TAIL));
  first_record = corner_slot(Q, first_slot);
  last_record = corner_slot(Q, NEW_TAIL);
  host.check_record(Q, first_record);
  host.check_record(Q, last_record);
  check(long_job.done && refused.done, "records of the live job and of the failed fetch not both read");
  check(ddr.injection_hits("descriptor behind a record in flight") == 1, "the descriptor read error did not hit");
  host.cq_head[Q] = (NEW_TAIL + 1) % host.cq_size[Q];
  host.qwrite(Q, MZ_RQ_CQ_HEAD, host.cq_head[Q]);

  // Restart past the failed entry
  ddr.fixed_latency = 0;
  host.qwrite(Q, MZ_RQ_SQ_HEAD, host.sq_tail[Q]);
  set_queue_enable(Q, 1);
  expect_reg(host.qreg(Q, MZ_RQ_STATUS), 32'hFF01, 0, "Q_STATUS after the restart");
  host.halted[Q] = 0;
  host.service_on[Q] = 1;
  corner_watching = 0;
endtask

// ABORT AFTER THE SWITCH TO FALLBACK
// A BG1 block with a one-iteration early-decision pass that fails and a cap of 16 falls back. The
// queue is aborted once the engines show the third iteration start, which is the second iteration
// of the fallback. The completion record must be a status-3 record with FALLBACK and every other
// field zero, the block stopped by the abort must write no CB status record, and the queue must
// run its next job after a restart.
task automatic test_ed_abort_switch();
  localparam int Q = 1;
  localparam byte FILL = 8'hA5;
  mz_job victim;
  mz_job whole;
  mz_job after;
  logic [127:0] full;
  logic [127:0] seen;
  bit [31:0] data;
  int starts;
  int issued;
  int waited;
  int cap;
  bit counting;
  setup_queue(Q, 8, 8);

  // Model of the whole job, which must fall back after its pass
  victim = load("top_ed_long", 0);
  place(victim, Q);
  cap = int'(victim.field(MZ_D_MAX_ITER, 8));
  whole = copy(victim, ".whole");
  whole.set_field(MZ_D_HARQ_ADDR, 64, alloc(victim.stride()));
  host.predict(whole);
  full = ed_status_expected(whole, 0);
  check(victim.field(MZ_D_ED_LIMIT, 8) == 1 && cap > 4 && full[MZ_S_FALLBACK] && full[MZ_S_ED_ITER+:8] == 1 &&
        full[MZ_S_ITER+:8] == cap && full[MZ_S_DECIDED_SUM+:32] != 0,
        $sformatf("model: no one-iteration pass with decided bits and a fallback to the cap (%s)",
                  ed_status_text(full)));

  // Iteration starts of every engine from the job's first beat
  victim.outcome = OUTCOME_ABORT;
  for (int i = 0; i < 16; i++) ddr.write_byte(victim.cbs_addr() + i, FILL);
  starts = 0;
  counting = 1;
  fork
    while (counting) begin
      @(posedge clk);
      if (victim.beats_sent != 0) starts += $countones(engine_iter_start);
    end
  join_none
  run_job(victim);
  waited = 0;
  while (starts < 3 && !victim.done && waited < 400000) begin
    @(posedge clk);
    waited++;
  end
  check(!victim.done, "the job completed before the abort");
  note($sformatf("abort of queue %0d after %0d iteration starts", Q, starts));
  set_queue_enable(Q, 1, 1);
  wait_done(victim);
  poll(host.qreg(Q, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  wait_cycles(100);
  counting = 0;
  issued = starts;

  // Completion record
  check(victim.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED && victim.seen_cpl[MZ_C_FALLBACK] === 1'b0,
        $sformatf("%s: record status %0d FALLBACK %0b, expected status 3 with FALLBACK 0",
                  victim.describe(), victim.seen_cpl[MZ_C_STATUS+:8], victim.seen_cpl[MZ_C_FALLBACK]));

  // CB status of the aborted block
  // A block stopped by an abort writes no CB status record, so its slot keeps the fill.
  seen = ed_status_seen(victim, 0);
  $display("ED ABORT SWITCH: %0d iteration starts seen, cap %0d", issued, cap);
  check(issued >= 3 && issued < cap, $sformatf("%s: abort after %0d iteration starts, not inside the fallback (cap %0d)",
                                               victim.describe(), issued, cap));
  check(seen === {16{FILL}}, $sformatf("%s: CB status record %s written for a block stopped by the abort",
                                        victim.describe(), ed_status_text(seen)));

  // The queue runs again
  restart_queue(Q);
  after = load("top_ed_crc", 0);
  place(after, Q);
  run_job(after);
  wait_done(after);
  ed_check_job(after);
  check_counters_at_end = 0;
endtask

`endif

task automatic run_test_corners(string name, output bit found);
  found = 1;
  case (name)
`ifndef MZ_LOOPBACK
    "cq_tail_halt": test_cq_tail_halt();
    "cq_tail_flight": test_cq_tail_flight();
    "ed_abort_switch": test_ed_abort_switch();
`endif
    default: found = 0;
  endcase
endtask
