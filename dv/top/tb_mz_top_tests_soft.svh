// Top-level tests of the soft output and HARQ_KEEP

// HELPERS

// Soft output on about half of the jobs of a random mix, and HARQ_KEEP on some retransmissions
function automatic void soft_draw(mz_job job, int t);
  if (chance(50)) soften(job);
  if (t > 0 && job.harq_en() && !job.new_data() && chance(20)) job.set_field(MZ_D_HARQ_KEEP, 1, 1);
endfunction

function automatic int soft_k0(mz_job job);
  int bg = int'(job.field(MZ_D_BG, 1));
  int zc = int'(job.field(MZ_D_ZC, 9));
  int rv = int'(job.field(MZ_D_RV, 2));
  int starts[2][4] = '{'{0, 17, 33, 56}, '{0, 13, 25, 43}};
  longint n = (bg == 0 ? 66 : 50) * zc;
  return int'(longint'(starts[bg][rv]) * job.ncb() / n) * zc;
endfunction

// Blocks whose soft output was compared against the model
function automatic int soft_blocks_seen(mz_job job);
  int count = 0;
  if (!job.done || job.op() != 0 || !job.soft_en() || job.exp_desc_err != 0) return 0;
  foreach (job.soft_key[r]) if (mz_soft_map::record_written(job.soft_key[r])) count++;
  return count;
endfunction

// Rate-matching cases among the compared blocks, each required by the tests written for it
int soft_qm[int];
int soft_rv[int];
int soft_bg[int];
int soft_lap;
int soft_rv3_wrap;
int soft_zc2_filler;
int soft_combined;
int soft_unaligned;
int soft_ea_eb;

function automatic void soft_tally();
  soft_qm.delete();
  soft_rv.delete();
  soft_bg.delete();
  soft_lap = 0;
  soft_rv3_wrap = 0;
  soft_zc2_filler = 0;
  soft_combined = 0;
  soft_unaligned = 0;
  soft_ea_eb = 0;
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    int seen = soft_blocks_seen(job);
    int f = int'(job.field(MZ_D_F, 16));
    int zc = int'(job.field(MZ_D_ZC, 9));
    int rv = int'(job.field(MZ_D_RV, 2));
    int bg = int'(job.field(MZ_D_BG, 1));
    int qm = int'(job.field(MZ_D_QM, 4));
    int n = (bg == 0 ? 66 : 50) * zc;
    if (seen == 0) continue;
    soft_qm[qm] += seen;
    soft_rv[rv] += seen;
    soft_bg[bg] += seen;
    for (int r = 0; r < job.cbs(); r++) begin
      if (!mz_soft_map::record_written(job.soft_key[r])) continue;
      if (job.e_of(r) > job.ncb() - f) soft_lap++;
      if (rv == 3 && job.ncb() < n && soft_k0(job) + job.e_of(r) + f > job.ncb()) soft_rv3_wrap++;
      if (zc == 2 && f > 0) soft_zc2_filler++;
      if (job.harq_en() && !job.new_data()) soft_combined++;
      if ((job.in_addr() + job.soft_offset(r)) % 64 != 0) soft_unaligned++;
      if (job.cbs() > 1 && job.e_of(0) != job.e_of(job.cbs() - 1)) soft_ea_eb++;
    end
  end
  note($sformatf("soft output: %0d blocks compared, %0d kept, %0d bytes at the bound; Qm %p, rv %p, BG index %p; laps %0d, rv 3 wraps %0d, Zc 2 with filler %0d, combined %0d, unaligned starts %0d, EA and EB %0d",
                 host.soft_blocks_compared, host.soft_blocks_kept, host.soft_saturated, soft_qm, soft_rv,
                 soft_bg, soft_lap, soft_rv3_wrap, soft_zc2_filler, soft_combined, soft_unaligned,
                 soft_ea_eb));
endfunction

// Any soft job of a random mix must have been compared, and a narrow build must reach the bound
function automatic void soft_require_mix();
  soft_tally();
  check(host.soft_blocks_compared > 0, "no soft output compared in the mix");
  if (LLR_W < 8)
    check(host.soft_saturated > 0, $sformatf("no soft byte at the LLR_W %0d bound", LLR_W));
endfunction

function automatic int soft_bytes_seen(mz_job job, int r);
  return mz_soft_map::blocks[job.soft_key[r]].bytes_seen;
endfunction

function automatic bit hard_bits_started(mz_job job);
  return ddr.granule_written.exists(job.out_addr() >> 4);
endfunction

function automatic bit record_issued(mz_job job, int r);
  return mz_soft_map::record_written(job.soft_key[r]);
endfunction

// TESTS

// Soft output over the rate-matching corners: every Qm, rv 0, 2, 3 and 1 of one HARQ process,
// limited buffers with rv 3 wrapping, a repetition lap, Zc 2 with filler on both base graphs and
// rv 2 combined onto rv 0
task automatic test_soft_cases();
  string singles[6] = '{"top_qm1", "top_qm2", "top_qm4", "top_qm6", "top_qm8", "top_zc2_bg2"};
  string chains[5] = '{"top_rv_chain", "top_lbrm_odd", "top_zc2_bg1", "top_repeat", "top_harq_retx"};
  int transmissions[5] = '{4, 2, 2, 2, 3};
  mz_job first;
  mz_job job;
  setup_queue(0);
  setup_queue(1);
  foreach (singles[i]) begin
    job = load(singles[i], 0);
    place(job, i % 2);
    soften(job);
    run_job(job);
  end
  foreach (chains[i]) begin
    first = load(chains[i], 0);
    place(first, 1);
    soften(first);
    if (i == 0) first.set_field(MZ_D_MAX_ITER, 8, 3);
    run_job(first);
    for (int t = 1; t < transmissions[i]; t++) begin
      job = load(chains[i], t);
      place(job, 1);
      share_harq(job, first);
      soften(job);
      if (i == 0 && t == 1) job.set_field(MZ_D_MAX_ITER, 8, 3);
      run_job(job);
    end
  end
  wait_all();
  soft_tally();
  check(soft_qm.exists(1) && soft_qm.exists(2) && soft_qm.exists(4) && soft_qm.exists(6) &&
        soft_qm.exists(8), $sformatf("soft output not compared for every Qm: %p", soft_qm));
  check(soft_rv.num() == 4, $sformatf("soft output not compared for every rv: %p", soft_rv));
  check(soft_bg.num() == 2, $sformatf("soft output not compared on both base graphs: %p", soft_bg));
  check(soft_lap > 0, "no block with a repetition lap");
  check(soft_rv3_wrap > 0, "no limited-buffer block with rv 3 wrapping");
  check(soft_zc2_filler > 0, "no Zc 2 block with filler");
  check(soft_combined > 0, "no combined block");
endtask

// Block 0 of a job with its LLRs cut to a sixteenth, so that it decodes for longer than the
// blocks after it
function automatic void soft_slow_first(mz_job job);
  for (int i = 0; i < job.packet_len[0]; i++)
    job.llr[job.packet_start[0]+i] = byte'(job.llr[job.packet_start[0]+i] / 16);
endfunction

// A three-block job with EA and EB whose later blocks start inside a beat and finish before
// block 0 on two engines, early decision with decided bits and with both fallbacks, and a block
// that fails at its cap
task automatic test_soft_decode();
  mz_job multi;
  mz_job job;
  int out_of_order = 0;
  setup_queue(0);
  setup_queue(2);
  multi = load("top_c3_bg1", 0);
  place(multi, 2);
  soften(multi);
  multi.set_field(MZ_D_MAX_ITER, 8, 6);
  soft_slow_first(multi);
  run_job(multi);
  job = load("top_c2_bg2_noisy", 0);
  place(job, 0);
  soften(job);
  job.set_field(MZ_D_MAX_ITER, 8, 4);
  run_job(job);
  job = load("top_ed_retx", 0);
  place(job, 0);
  soften(job);
  run_job(job);
  job = load("top_ed_crc_crcbad", 0);
  place(job, 0);
  soften(job);
  run_job(job);
  job = load("top_ed_limit", 0);
  place(job, 2);
  soften(job);
  run_job(job);
  wait_all();
  ed_check_all();
  soft_tally();

  if (NUM_ENGINES > 1)
    for (int r = 1; r < multi.cbs(); r++)
      if (mz_soft_map::blocks[multi.soft_key[r]].record_cycle <
          mz_soft_map::blocks[multi.soft_key[0]].record_cycle)
        out_of_order++;
  note($sformatf("%0d blocks of %s wrote their status before block 0", out_of_order, multi.name));
  if (NUM_ENGINES > 1) check(out_of_order > 0, "no block of the three-block job finished before block 0");
  check(soft_ea_eb > 0 && soft_unaligned > 0, "no block of a job with EA and EB starting inside a beat");
  check(ed_cbs_decided > 0, "no soft block with decided bits");
  check(ed_cbs_fallback > 0, "no soft block fell back");
  check(cbs_ending(0, 1, 1) > 0, "no soft block failed at its cap");
endtask

// HARQ_KEEP: a new-data write-back and two HARQ_KEEP passes of the next transmission back to
// back, which read the write-back and leave it in place, then the last pass, which writes
// its own. A HARQ_KEEP job without HARQ_EN is refused by check 12.
task automatic test_soft_keep();
  mz_job first;
  mz_job keep[2];
  mz_job last;
  mz_job refused;
  longint unsigned area;
  int lines;
  int once = 0;
  int twice = 0;
  longint unsigned written_back = 0;
  setup_queue(0);
  setup_queue(1);
  first = load("top_harq_retx", 0);
  place(first, 0);
  soften(first);
  area = first.harq_addr();
  lines = first.cbs() * first.stride() / 64;
  run_job(first);
  foreach (keep[i]) begin
    keep[i] = load("top_harq_retx", 1);
    place(keep[i], 0);
    share_harq(keep[i], first);
    soften(keep[i]);
    keep[i].set_field(MZ_D_HARQ_KEEP, 1, 1);
    run_job(keep[i]);
  end
  wait_all();
  check(host.keep_areas_checked == 2, $sformatf("%0d HARQ_KEEP areas checked, 2 expected",
                                                host.keep_areas_checked));
  host.compare_bytes({first.name, " HARQ after the HARQ_KEEP passes"}, area, first.exp_harq, "HARQ");
  for (int l = 0; l < lines; l++)
    if (ddr.harq_line_writes.exists((area >> 6) + l) && ddr.harq_line_writes[(area>>6)+l] == 1) once++;
  check(once == lines, $sformatf("%0d of %0d HARQ lines written once after the HARQ_KEEP passes", once,
                                 lines));
  for (int l = 0; l < lines; l++)
    if (ddr.harq_line_cycle.exists((area >> 6) + l) && ddr.harq_line_cycle[(area>>6)+l] > written_back)
      written_back = ddr.harq_line_cycle[(area>>6)+l];
  note($sformatf("write-back of %s ends at cycle %0d, the HARQ_KEEP passes' first LLR beats at %0d and %0d",
                 first.name, written_back, keep[0].first_beat_cycle, keep[1].first_beat_cycle));
  check(keep[0].first_beat_cycle < written_back, "the first HARQ_KEEP pass came after the write-back ended");

  last = load("top_harq_retx", 1);
  place(last, 0);
  share_harq(last, first);
  soften(last);
  run_job(last);
  refused = load("top_small", 0);
  place(refused, 1);
  soften(refused);
  refused.set_field(MZ_D_HARQ_EN, 1, 0);
  refused.set_field(MZ_D_HARQ_KEEP, 1, 1);
  run_job(refused);
  wait_all();
  check(refused.exp_desc_err == MZ_DE_KEEP && refused.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_KEEP,
        $sformatf("HARQ_KEEP without HARQ_EN gave code %0d", refused.seen_cpl[MZ_C_DESC_ERR+:8]));
  for (int l = 0; l < lines; l++)
    if (ddr.harq_line_writes.exists((area >> 6) + l) && ddr.harq_line_writes[(area>>6)+l] == 2) twice++;
  check(twice == lines, $sformatf("%0d of %0d HARQ lines written twice after the last pass", twice, lines));
  check(host.soft_blocks_compared >= 4, "soft output of the HARQ_KEEP passes not compared");
  soft_tally();
  check_counters_at_end = 0;
endtask

// Abort of queue 3 while its block has started its hard bits and waits for SOR behind a
// large queue-1 block, then while its block is inside SOR. The block writes its soft output and
// status in full, the job completes aborted, and the restarted queue's next job is checked.
task automatic soft_abort_case(bit in_sor);
  mz_job big;
  mz_job victim;
  mz_job after;
  bit [31:0] data;
  bit ready = 0;
  bit record_before_abort;
  int waited = 0;
  longint unsigned abort_cycle;
  longint unsigned slot;
  big = load("top_latency", 0);
  place(big, 1);
  soften(big);
  run_job(big);
  // Inside SOR the victim must outlast the DMA's 128-beat write staging, or its last request has
  // been issued, and its record chosen, before its first soft bytes reach memory.
  victim = load(in_sor ? "top_abort" : "top_small", 0);
  place(victim, 3);
  soften(victim);
  victim.outcome = OUTCOME_ABORT;
  host.submit(victim);

  // The victim's packet follows once the large block's hard bits are out, and the write channel
  // slows so that its drain is still running when the victim's readout comes
  while (!hard_bits_started(big) && waited < 400000) begin
    @(posedge clk);
    waited++;
  end
  // Interrupt service is held so that the abort's register write waits for no record reads
  ddr.w_ready_pct = 25;
  host.service_on[1] = 0;
  host.service_on[3] = 0;
  source.send(victim, 0, victim.packet_len.size());
  waited = 0;
  while (!ready && waited < 200000 && !record_issued(victim, 0)) begin
    @(posedge clk);
    waited++;
    if (in_sor) ready = soft_bytes_seen(victim, 0) > 0;
    else
      ready = hard_bits_started(victim) && soft_bytes_seen(victim, 0) == 0 && !record_issued(big, 0);
  end
  if (!passed(ready)) begin
    fail($sformatf("abort %s SOR: the case was not reached (victim hard bits %0b, soft bytes %0d, record %0b)",
                   in_sor ? "inside" : "behind a block in", hard_bits_started(victim),
                   soft_bytes_seen(victim, 0), record_issued(victim, 0)));
  end else begin
    note($sformatf("abort of queue 3 with %s: %0d of its %0d soft bytes written, %0d of %0d of %s",
                   victim.name, soft_bytes_seen(victim, 0), victim.e_of(0), soft_bytes_seen(big, 0),
                   big.e_of(0), big.name));
  end
  set_queue_enable(3, 1, 1);
  abort_cycle = cycle;
  record_before_abort = record_issued(victim, 0);
  note($sformatf("abort written at cycle %0d, %0d of %0d soft bytes of %s written by then%s", abort_cycle,
                 soft_bytes_seen(victim, 0), victim.e_of(0), victim.name,
                 record_before_abort ? ", and its CB status record" : ""));
  check(!record_before_abort, "the victim's CB status record was issued before the abort's register write ended");
  ddr.w_ready_pct = 85;
  host.service_on[1] = 1;
  host.service_on[3] = 1;
  wait_done(victim);
  slot = (host.cq_base[3] + 64 * victim.sq_index) >> 4;
  if (ddr.granule_written.exists(slot))
    note($sformatf("%s completion record written at cycle %0d, %0d cycles after the abort", victim.name,
                   ddr.granule_written[slot], ddr.granule_written[slot] - abort_cycle));
  wait_done(big);
  poll(host.qreg(3, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  check(record_issued(victim, 0), $sformatf("%s: aborted block wrote no CB status record", victim.name));
  wait_cycles(100);

  restart_queue(3);
  after = load("top_qm4", 0);
  place(after, 3);
  soften(after);
  run_job(after);
  wait_done(after);
  check(soft_blocks_seen(after) == 1, "the job after the abort wrote no soft output");
endtask

task automatic test_soft_abort();
  int compared;
  setup_queue(1);
  setup_queue(3);
  soft_abort_case(0);
  compared = host.soft_blocks_compared;
  soft_abort_case(1);
  check(host.soft_blocks_compared - compared == 3, $sformatf(
        "%0d blocks compared in the second abort, 3 expected", host.soft_blocks_compared - compared));
  soft_tally();
  check_counters_at_end = 0;
endtask

// An error response on a soft write, stalls and reordering on the write channel, a queue-0
// block that arrives while SOR serves a queue-1 block, and a reset while soft output drains with
// a register access in the first cycle after it
task automatic test_soft_traffic();
  mz_job job;
  mz_job big;
  mz_job urgent;
  mz_job early;
  bit [31:0] data;
  int stalls = 0;
  int waited = 0;
  bit during = 0;
  check_counters_at_end = 0;
  setup_queue(0);
  setup_queue(1);

  // error response on the soft area of block 1
  job = load("top_c2_bg2", 0);
  place(job, 0);
  soften(job);
  ddr.inject(job.in_addr() + job.soft_offset(1) + 64, 64, 1, 1, "soft");
  job.data_wr_err = 1;
  run_job(job);
  wait_done(job);
  check(ddr.injection_hits("soft") == 1, "injected soft write error never hit");
  check(job.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_WRITE_ERR && job.seen_cpl[MZ_C_DATA_WR_ERR],
        $sformatf("soft write error: record status %0d", job.seen_cpl[MZ_C_STATUS+:8]));
  host.read32(MZ_R_ERR, data);
  check(data[10], "ERR[10] not set by a soft write error");
  host.write32(MZ_R_ERR, 32'h700);

  // stalls and reordering on the write channel, with a queue-0 block arriving during a queue-1 drain
  ddr.w_ready_pct = 30;
  ddr.b_valid_pct = 40;
  ddr.reorder = 1;
  fork
    forever begin
      @(posedge clk);
      if (axi.wvalid && !axi.wready) stalls++;
    end
  join_none
  big = load("top_full_rv2", 0);
  place(big, 1);
  soften(big);
  run_job(big);
  urgent = load("top_qm2", 0);
  place(urgent, 0);
  soften(urgent);
  host.submit(urgent);
  while (waited < 400000 && soft_bytes_seen(big, 0) == 0 && !record_issued(big, 0)) begin
    @(posedge clk);
    waited++;
  end
  source.send(urgent, 0, 1);
  while (urgent.packets_sent == 0 && waited < 400000) begin
    @(posedge clk);
    waited++;
  end
  during = soft_bytes_seen(big, 0) > 0 && !record_issued(big, 0);
  wait_all();
  check(during, "the queue-0 block did not arrive while the queue-1 block drained");
  check(stalls > 100, $sformatf("%0d write stall cycles", stalls));
  check(soft_blocks_seen(big) == 1 && soft_blocks_seen(urgent) == 1, "soft output of the drain case not compared");
  note($sformatf("%0d write beats stalled", stalls));
  ddr.w_ready_pct = 85;
  ddr.b_valid_pct = 80;

  // reset while a block's soft output drains
  big = load("top_full_rv2", 0);
  place(big, 1);
  soften(big);
  run_job(big);
  waited = 0;
  ddr.w_ready_pct = 30;
  while (waited < 400000 && soft_bytes_seen(big, 0) == 0 && !record_issued(big, 0)) begin
    @(posedge clk);
    waited++;
  end
  check(soft_bytes_seen(big, 0) > 0 && !record_issued(big, 0), "no soft drain in flight at the reset");
  @(posedge clk);
  rst_n <= 1'b0;
  host.reset();
  wait_cycles(3);
  forget_jobs();
  queues_used.delete();
  ddr.w_ready_pct = 100;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  lite_write_read_same_cycle(host.qreg(5, MZ_RQ_IRQ_EN), 32'h1, data);
  check(data[0] == 1'b1, "register read in the first cycle after reset did not see its write");
  host.qwrite(5, MZ_RQ_IRQ_EN, 0);
  ddr.w_ready_pct = 85;
  check_after_reset();
  setup_queue(1);
  early = load("top_qm6", 0);
  place(early, 1);
  soften(early);
  run_job(early);
  wait_done(early);
  check(soft_blocks_seen(early) == 1, "soft output after the reset not compared");
  soft_tally();
endtask

// A two-block BPSK job with an odd G, so that block 1 starts at IN_ADDR + 3903, the last byte of a
// beat
task automatic test_soft_offset_63();
  mz_job job;
  setup_queue(1);
  job = load("top_qm1_c2", 0);
  place(job, 1);
  soften(job);
  check(job.cbs() == 2 && (job.in_addr() + job.soft_offset(1)) % 64 == 63,
        $sformatf("block 1 of %0d starts at byte %0d of its beat", job.cbs(),
                  (job.in_addr() + job.soft_offset(1)) % 64));
  run_job(job);
  wait_all();
  check(soft_blocks_seen(job) == 2, $sformatf("soft output of %0d of 2 blocks compared", soft_blocks_seen(job)));
  soft_tally();
endtask

task automatic run_test_soft(string name, output bit found);
  found = 1;
  case (name)
    "soft_cases": test_soft_cases();
    "soft_decode": test_soft_decode();
    "soft_keep": test_soft_keep();
    "soft_abort": test_soft_abort();
    "soft_traffic": test_soft_traffic();
    "soft_offset_63": test_soft_offset_63();
    default: found = 0;
  endcase
endtask
