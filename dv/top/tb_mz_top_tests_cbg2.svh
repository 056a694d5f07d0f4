// Top-level tests of CBG context rewrites, aborts and headers, and of CBG encode output that ends on a beat

// PORT LOG
// Every AW and AR handshake with its length
longint unsigned rule_aw_addr[$];
int rule_aw_beats[$];
longint unsigned rule_aw_cycle[$];
longint unsigned rule_ar_addr[$];
int rule_ar_beats[$];
int rule_ar_id[$];
longint unsigned rule_ar_cycle[$];
bit rule_watching;

task automatic rule_watch();
  if (rule_watching) return;
  rule_watching = 1;
  fork
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1 && axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        rule_aw_addr.push_back(axi.awaddr);
        rule_aw_beats.push_back(int'(axi.awlen) + 1);
        rule_aw_cycle.push_back(cycle);
      end
      if (rst_n === 1'b1 && axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        rule_ar_addr.push_back(axi.araddr);
        rule_ar_beats.push_back(int'(axi.arlen) + 1);
        rule_ar_id.push_back(int'(axi.arid));
        rule_ar_cycle.push_back(cycle);
      end
    end
  join_none
endtask

// Write bursts from cycle from on that touch bytes lo to hi - 1
function automatic int rule_writes(longint unsigned lo, longint unsigned hi, longint unsigned from);
  int count = 0;
  foreach (rule_aw_addr[i])
  if (rule_aw_cycle[i] >= from && rule_aw_addr[i] < hi && rule_aw_addr[i] + 64 * rule_aw_beats[i] > lo)
    count++;
  return count;
endfunction

function automatic int rule_reads(longint unsigned lo, longint unsigned hi, longint unsigned from);
  int count = 0;
  foreach (rule_ar_addr[i])
  if (rule_ar_cycle[i] >= from && rule_ar_addr[i] < hi && rule_ar_addr[i] + 64 * rule_ar_beats[i] > lo)
    count++;
  return count;
endfunction

// Cycle of the last write from cycle from on that touches bytes lo to hi - 1, 0 when none
function automatic longint unsigned rule_write_cycle(longint unsigned lo, longint unsigned hi,
                                                     longint unsigned from);
  longint unsigned at = 0;
  foreach (rule_aw_addr[i])
  if (rule_aw_cycle[i] >= from && rule_aw_addr[i] < hi && rule_aw_addr[i] + 64 * rule_aw_beats[i] > lo)
    at = rule_aw_cycle[i];
  return at;
endfunction

// Cycle of the first read from cycle from on that touches bytes lo to hi - 1, 0 when none
function automatic longint unsigned rule_read_cycle(longint unsigned lo, longint unsigned hi,
                                                    longint unsigned from);
  foreach (rule_ar_addr[i])
  if (rule_ar_cycle[i] >= from && rule_ar_addr[i] < hi && rule_ar_addr[i] + 64 * rule_ar_beats[i] > lo)
    return rule_ar_cycle[i];
  return 0;
endfunction

// Waits for the descriptor read of a posted job, and gives its cycle
task automatic rule_wait_fetch(mz_job job, longint unsigned from, output longint unsigned at);
  longint unsigned slot = host.sq_base[job.queue] + 64 * job.sq_index;
  int waited = 0;
  at = 0;
  while (at == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
    at = rule_read_cycle(slot, slot + 64, from);
  end
  check(at != 0, $sformatf("%s: descriptor never read", job.describe()));
endtask

// Waits for the read beat that brings a job's descriptor
task automatic rule_wait_descriptor_beat(mz_job job, output longint unsigned at);
  int waited = 0;
  at = 0;
  while (at == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
    if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rid == 0 && axi.rdata == job.desc) at = cycle;
  end
  check(at != 0, $sformatf("%s: descriptor beat never seen", job.describe()));
endtask

// Waits until a CB status record of every scheduled block has been issued since cycle from. Each
// block writes its record in a burst of its own.
task automatic rule_wait_statuses(mz_job job, longint unsigned from);
  int waited = 0;
  while (rule_writes(job.cbs_addr(), job.cbs_addr() + 16 * job.cbs(), from) < job.cprime() && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  check(rule_writes(job.cbs_addr(), job.cbs_addr() + 16 * job.cbs(), from) >= job.cprime(),
        $sformatf("%s: CB status records not all written", job.describe()));
endtask

task automatic rule_abort_done(int q);
  bit [31:0] data;
  while (source.busy()) @(posedge clk);
  poll(host.qreg(q, MZ_RQ_STATUS), 1 << MZ_QSTATUS_ABORT_DONE, 1 << MZ_QSTATUS_ABORT_DONE, 20000, data);
  wait_cycles(100);
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, $sformatf("drain entries after the aborted jobs of queue %0d", q));
  restart_queue(q);
endtask

function automatic int rule_byte_field(longint unsigned addr, int lsb, int width);
  int value = 0;
  for (int b = 0; b < width; b++) begin
    byte data = ddr.read_byte(addr + (lsb + b) / 8);
    value[b] = data[(lsb+b)%8];
  end
  return value;
endfunction

// DECODE STEPS

// The second transmission halves CBG_MAX, so the stored header matches it in C and TBS and differs in
// M. The group it does not carry counts as failed, and a third transmission of that group ends OK.
task automatic rule_wrong_m();
  mz_job tx[3];
  int status[3] = '{MZ_ST_DECODE_FAIL, MZ_ST_DECODE_FAIL, MZ_ST_OK};
  int ack[3] = '{8'b1110, 8'b01, 8'b11};
  for (int t = 0; t < 3; t++) begin
    tx[t] = cbg_load("cbg_wrong_m", t);
    if (t == 0) place(tx[t], 0);
    else cbg_follow(tx[t], tx[0], 0);
    if (t == 1) begin
      longint unsigned ctx = tx[0].ctx_addr();
      int c = rule_byte_field(ctx, MZ_X_C, 8);
      int m = rule_byte_field(ctx, MZ_X_M, 4);
      int tbs = rule_byte_field(ctx, MZ_X_TBS, 24);
      $display("CBG M HEADER: stored C %0d M %0d TBS %0d, job C %0d M %0d TBS %0d", c, m, tbs,
               tx[1].cbs(), tx[1].groups(), tx[1].tbs());
      check(c == tx[1].cbs() && tbs == tx[1].tbs() && m != tx[1].groups(),
            "case not reached: the stored header does not differ from the job in M alone");
    end
    cbg_run(tx[t]);
    cbg_expect(tx[t], status[t], ack[t]);
  end
  check(tx[1].exp_ctx_read && tx[1].exp_cpl[MZ_C_CBG_CTX_ERR] && tx[1].seen_cpl[MZ_C_CBG_CTX_ERR],
        "CBG_CTX_ERR not set by a header of another M");
  check(int'(tx[1].seen_cpl[MZ_C_CB_PASSED+:8]) == 2, $sformatf(
        "CB_PASSED %0d after a header of another M, the carried blocks alone may count",
        tx[1].seen_cpl[MZ_C_CB_PASSED+:8]));
  check(!tx[2].seen_cpl[MZ_C_CBG_CTX_ERR], "CBG_CTX_ERR set on the context the job before wrote");
  cbg_check_sent(tx[2]);
endtask

// Review row G9: every context write is refused, as when software reserved 16 C bytes. The context
// and the record are rewritten once, and the refused rewrite starts nothing more.
task automatic rule_rewrite_refused();
  mz_job first;
  mz_job retx;
  byte stored[$];
  longint unsigned from;
  longint unsigned ring_lo = host.cq_base[0];
  longint unsigned ring_hi = host.cq_base[0] + 64 * host.cq_size[0];
  int contexts;
  int records;
  string order;
  bit [31:0] data;
  first = cbg_load("cbg_ctx", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 0);
  for (int i = 0; i < 64; i++) stored.push_back(ddr.read_byte(retx.ctx_addr() + i));
  ddr.inject(retx.ctx_addr(), 64, 1, -1, "every context write");
  retx.data_wr_err = 1;
  from = cycle;
  run_job(retx);

  // The memory leaves a refused beat as it was, so the context read back is the one before
  retx.exp_ctx = stored;
  wait_done(retx);
  cbg_check_seen(retx);
  cbg_expect(retx, MZ_ST_WRITE_ERR, 8'b10);
  wait_cycles(1000);

  contexts = rule_writes(retx.ctx_addr(), retx.ctx_addr() + 64, from);
  records = rule_writes(ring_lo, ring_hi, from);
  foreach (rule_aw_addr[i]) begin
    if (rule_aw_cycle[i] < from) continue;
    if (rule_aw_addr[i] == retx.ctx_addr()) order = {order, " context"};
    if (rule_aw_addr[i] >= ring_lo && rule_aw_addr[i] < ring_hi) order = {order, " record"};
  end
  $display("CBG REWRITE REFUSED: writes in order:%s; %0d refused", order,
           ddr.injection_hits("every context write"));
  check(ddr.injection_hits("every context write") == 2 && contexts == 2, $sformatf(
        "%0d context writes (%0d refused), the first and one rewrite expected", contexts,
        ddr.injection_hits("every context write")));
  check(records == 2, $sformatf("%0d record writes, the first and one rewrite expected", records));
  check(order == " context record context record", $sformatf("context and record writes in order%s", order));
  host.read32(MZ_R_ERR, data);
  check(data[10], "ERR[10] not set by refused context writes");
  host.write32(MZ_R_ERR, 32'h700);
endtask

// Review row G10: queue 1 holds a CBG job that failed check 8 (CBS_ADDR off its 64-byte grid) behind
// a job still waiting for packets, and is aborted. The refused job completes with status 3 and
// never reads or writes a context.
task automatic rule_refused_abort();
  mz_job holder;
  mz_job refused;
  longint unsigned from;
  longint unsigned fetched;
  longint unsigned lo;
  longint unsigned hi;
  int index;
  holder = cbg_load("cbg_ctx", 0);
  place(holder, 1);
  holder.outcome = OUTCOME_ABORT;
  source.pause_job = holder.index;
  source.pause_packet = 0;
  source.pause_beat = 1;
  run_job(holder);
  refused = cbg_load("cbg_ctx", 1);
  place(refused, 1);
  refused.set_field(MZ_D_CBS_ADDR, 64, refused.cbs_addr() + 16);
  refused.outcome = OUTCOME_ABORT;
  from = cycle;
  host.submit(refused);
  check(refused.exp_desc_err == 8, $sformatf("%s: the model gives code %0d, the case needs 8", refused.name,
                                             refused.exp_desc_err));
  rule_wait_fetch(refused, from, fetched);
  while (!source.paused) @(posedge clk);
  wait_cycles(300);
  find_drain(refused.tag(), refused.cprime(), index);
  check(index >= 0 && !refused.done && !holder.done,
        "case not reached: the refused job has no drain entry, or a record came before the abort");
  set_queue_enable(1, 1, 1);
  source.release_pause();
  source.send(refused, 0, refused.packet_len.size());
  wait_done(holder);
  wait_done(refused);
  check(holder.ctx_checked, "context of the aborted job ahead not compared");
  rule_abort_done(1);

  // Its status area and the beats around its context, at any time
  lo = refused.cbs_addr() >> 6 << 6;
  hi = (refused.ctx_addr() + 64 + 63) >> 6 << 6;
  $display("CBG REFUSED ABORT: descriptor read at %0d, record status %0d, %0d reads and %0d writes at %h to %h",
           fetched, refused.seen_cpl[MZ_C_STATUS+:8], rule_reads(lo, hi, 0), rule_writes(lo, hi, 0), lo,
           hi - 1);
  check(rule_reads(lo, hi, 0) == 0 && rule_writes(lo, hi, 0) == 0,
        "the refused job's context or status area was read or written");
endtask

// Review row G11: ABORT is written before a CBG job's context read is issued, either while its
// descriptor read is out (the memory answers it 600 cycles late) or at its descriptor beat, with
// AR held low until the ABORT write is answered. The job must still read the context, then write
// it with the carried group emptied and the other as read.
task automatic rule_abort_before_read(mz_job first, bit at_beat);
  mz_job retx;
  longint unsigned from;
  longint unsigned fetched;
  longint unsigned beat;
  longint unsigned aborted;
  longint unsigned context_read;
  int ready_pct = ddr.ar_ready_pct;
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 2);
  // The first variant's job leaves the stored buffers undefined
  if (at_beat) retx.set_field(MZ_D_NEW_DATA, 1, 1);
  retx.outcome = OUTCOME_ABORT;
  from = cycle;
  if (!at_beat) begin
    ddr.fixed_latency = 1;
    ddr.fixed_rd_lat = 600;
    // The waits start a cycle late, once submit has given the job its ring index
    fork
      host.submit(retx);
      begin
        @(posedge clk);
        rule_wait_descriptor_beat(retx, beat);
      end
      begin
        @(posedge clk);
        rule_wait_fetch(retx, from, fetched);
        set_queue_enable(2, 1, 1);
        aborted = cycle;
        ddr.fixed_latency = 0;
      end
    join
  end else begin
    fork
      host.submit(retx);
      begin
        rule_wait_descriptor_beat(retx, beat);
        ddr.ar_ready_pct = 0;
      end
    join
    set_queue_enable(2, 1, 1);
    aborted = cycle;
    ddr.ar_ready_pct = ready_pct;
  end
  check(retx.exp_ctx_read, "the model reads no context for the job");
  source.send(retx, 0, retx.packet_len.size());
  wait_done(retx);
  context_read = rule_read_cycle(retx.ctx_addr(), retx.ctx_addr() + 64, from);
  $display("CBG ABORT BEFORE CONTEXT READ (%s): descriptor beat at %0d, ABORT answered at %0d, context read at %0d, record status %0d",
           at_beat ? "at the descriptor beat" : "descriptor read out", beat, aborted, context_read,
           retx.seen_cpl[MZ_C_STATUS+:8]);
  check(at_beat || beat > aborted, "case not reached: the descriptor beat came before the ABORT write");
  check(context_read > aborted, $sformatf(
        "context read at %0d, not after the ABORT write answered at %0d", context_read, aborted));
  check(rule_reads(retx.ctx_addr(), retx.ctx_addr() + 64, from) == 1, "context not read exactly once");
  foreach (rule_ar_addr[i])
  if (rule_ar_cycle[i] >= from && rule_ar_addr[i] == retx.ctx_addr())
    check(rule_ar_id[i] == 0 && rule_ar_beats[i] == 1, $sformatf(
          "context read on ID %0d with %0d beats, one beat on ID 0 expected", rule_ar_id[i], rule_ar_beats[i]));
  check(retx.ctx_checked, "context of the aborted job not compared");
  rule_abort_done(2);
endtask

// The abort of a job whose blocks have all completed, with its record held by a full ring of two
// entries while ABORT is written. The record has status 3 and the context is that of a completed job.
task automatic rule_abort_held();
  mz_job first;
  mz_job filler;
  mz_job retx;
  bit [31:0] tail;
  bit [31:0] data;
  longint unsigned from;
  longint unsigned aborted;
  setup_queue(3, 16, 2);
  first = cbg_load("cbg_ctx", 0);
  place(first, 3);
  cbg_run(first);
  host.service_on[3] = 0;
  filler = cbg_load("cbg_c1_n2", 0);
  place(filler, 3);
  run_job(filler);
  tail = (host.cq_head[3] + 1) % 2;
  poll(host.qreg(3, MZ_RQ_CQ_TAIL), '1, tail, 40000, data);

  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 3);
  retx.outcome = OUTCOME_ABORT;
  from = cycle;
  run_job(retx);
  retx.exp_ctx_abort = retx.exp_ctx;
  rule_wait_statuses(retx, from);
  wait_cycles(500);
  host.qread(3, MZ_RQ_CQ_TAIL, data);
  check(data == tail && !retx.done, "case not reached: the record was not held by the full ring");
  set_queue_enable(3, 1, 1);
  aborted = cycle;
  host.service_on[3] = 1;
  wait_done(filler);
  wait_done(retx);
  $display("CBG ABORT COMPLETED (held record): last CB status AW at %0d, ABORT answered at %0d, context AW at %0d, record status %0d",
           rule_write_cycle(retx.cbs_addr(), retx.cbs_addr() + 16 * retx.cbs(), from), aborted,
           rule_write_cycle(retx.ctx_addr(), retx.ctx_addr() + 64, from), retx.seen_cpl[MZ_C_STATUS+:8]);
  check(retx.ctx_checked, "context of the completed job not compared");
  rule_abort_done(3);
endtask

// ABORT written as soon as the CB status record of the job's last block is issued, so its record may
// already be issued too. Either record is right, and the context must be that of a completed job.
task automatic rule_abort_late();
  mz_job first;
  mz_job retx;
  longint unsigned from;
  longint unsigned aborted;
  setup_queue(3);
  first = cbg_load("cbg_ctx", 0);
  place(first, 3);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 3);
  retx.outcome = OUTCOME_MODEL_OR_ABORT;
  from = cycle;
  run_job(retx);
  retx.exp_ctx_abort = retx.exp_ctx;
  rule_wait_statuses(retx, from);
  set_queue_enable(3, 1, 1);
  aborted = cycle;
  wait_done(retx);
  $display("CBG ABORT COMPLETED (at the last status): last CB status AW at %0d, last hard-bit AW at %0d, ABORT answered at %0d, context AW at %0d, record AW at %0d, record status %0d",
           rule_write_cycle(retx.cbs_addr(), retx.cbs_addr() + 16 * retx.cbs(), from),
           rule_write_cycle(retx.out_addr(), retx.out_addr() + retx.tbs() / 8, from), aborted,
           rule_write_cycle(retx.ctx_addr(), retx.ctx_addr() + 64, from),
           rule_write_cycle(host.cq_base[3], host.cq_base[3] + 64 * host.cq_size[3], from),
           retx.seen_cpl[MZ_C_STATUS+:8]);
  check(retx.ctx_checked, "context of the completed job not compared");
  rule_abort_done(3);
endtask

// ENCODE STEP
// Review row G13: CBG encode jobs whose G fills whole beats and whose last block is not scheduled.
// The output is written in exactly G/512 beats, none past them, and the bytes after G keep their
// values.
task automatic rule_whole_beats();
  mz_job jobs[$];
  mz_job job;
  dl_start();
  job = cbg_small_job("c2 n2 block 1 out", 2, 16, 2, 12, 2, 0);
  cbg_set(job, 2, 2'b01, 4096);
  jobs.push_back(job);
  job = cbg_small_job("c3 n4 block 2 out", 2, 16, 3, 12, 4, 1);
  cbg_set(job, 4, 3'b011, 2048);
  jobs.push_back(job);
  foreach (jobs[i]) cbg_submit(jobs[i], i);
  foreach (jobs[i]) wait_done(jobs[i]);
  foreach (jobs[i]) begin
    int beats = jobs[i].exp_g / 512;
    longint unsigned out = jobs[i].out_addr();
    int written = 0;
    int past = 0;
    foreach (rule_aw_addr[a])
    for (int b = 0; b < rule_aw_beats[a]; b++) begin
      longint unsigned addr = rule_aw_addr[a] + 64 * b;
      if (addr < out || addr >= out + 4096) continue;
      if (addr < out + 64 * beats) written++;
      else past++;
    end
    $display("ENC CBG WHOLE BEATS: %s: %s, G %0d, %0d beats written, %0d past G, status %0d", jobs[i].name,
             cbg_text(jobs[i]), jobs[i].exp_g, written, past, jobs[i].seen_cpl[MZ_C_STATUS+:8]);
    check(jobs[i].exp_g % 512 == 0 && beats > 0 && !jobs[i].scheduled(jobs[i].cbs() - 1),
          $sformatf("%s: case not reached, G %0d", jobs[i].name, jobs[i].exp_g));
    check(jobs[i].exp_status == MZ_ST_OK, $sformatf("%s: the model gives status %0d", jobs[i].name,
                                                    jobs[i].exp_status));
    check(written == beats && past == 0, $sformatf("%s: %0d beats written over G, %0d past it, %0d expected",
                                                   jobs[i].name, written, past, beats));
    cbg_check_tail(jobs[i]);
  end
  dl_finish();
endtask

// TESTS

task automatic test_cbg_ctx_rules();
  mz_job first;
  check_counters_at_end = 0;
  rule_watch();
  setup_queue(0);
  setup_queue(1);
  setup_queue(2);

  // HEADER AND REWRITE
  rule_wrong_m();
  rule_rewrite_refused();

  // ABORTS
  rule_refused_abort();
  first = cbg_load("cbg_ctx", 0);
  place(first, 2);
  cbg_run(first);
  rule_abort_before_read(first, 0);
  rule_abort_before_read(first, 1);
  rule_abort_held();

  // ENCODE
  rule_whole_beats();
endtask

task automatic test_cbg_abort_late();
  check_counters_at_end = 0;
  rule_watch();
  rule_abort_late();
endtask

task automatic run_test_cbg2(string name, output bit found);
  found = 1;
  case (name)
    "cbg_ctx_rules": test_cbg_ctx_rules();
    "cbg_abort_late": test_cbg_abort_late();
    default: found = 0;
  endcase
endtask
