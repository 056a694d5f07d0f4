// Top-level tests of early decision

// HELPERS

// Early-decision figures seen over the test, from the CB status records in memory
int ed_cbs_seen;
int ed_cbs_decided;
int ed_cbs_fallback;
int ed_cbs_passed_early;
int ed_records_fallback;

// CB status record r of a job as written to memory
function automatic logic [127:0] ed_status_seen(mz_job job, int r);
  logic [127:0] status;
  for (int b = 0; b < 16; b++) status[8*b+:8] = ddr.read_byte(job.cbs_addr() + 16 * r + b);
  return status;
endfunction

function automatic logic [127:0] ed_status_expected(mz_job job, int r);
  logic [127:0] status;
  for (int b = 0; b < 16; b++) status[8*b+:8] = job.exp_cbs[16*r+b];
  return status;
endfunction

function automatic string ed_status_text(logic [127:0] status);
  return $sformatf("pass %0b crc_ok %0b syn_zero %0b fallback %0b iter %0d ed_iter %0d decided_sum %0d app_writes %0d",
                   status[MZ_S_PASS], status[MZ_S_CRC_OK], status[MZ_S_SYN_ZERO], status[MZ_S_FALLBACK],
                   status[MZ_S_ITER+:8], status[MZ_S_ED_ITER+:8], status[MZ_S_DECIDED_SUM+:32],
                   status[MZ_S_APP_WRITES+:32]);
endfunction

// Early-decision fields of every CB status of a completed job against the model, one by one,
// with the test's tallies
function automatic void ed_check_job(mz_job job);
  logic [127:0] seen;
  logic [127:0] expected;
  if (!job.done || job.exp_desc_err != 0 || job.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED) return;
  // The later transmissions of a CBG transport block write over its CB status records, which were
  // compared with the model when its record came
  if (job.cbg_en()) return;
  check(job.seen_cpl[MZ_C_FALLBACK] === job.exp_cpl[MZ_C_FALLBACK],
        $sformatf("%s: record FALLBACK %0b, model %0b", job.describe(), job.seen_cpl[MZ_C_FALLBACK],
                  job.exp_cpl[MZ_C_FALLBACK]));
  if (job.seen_cpl[MZ_C_FALLBACK]) ed_records_fallback++;
  for (int r = 0; r < job.exp_num_cbs; r++) begin
    seen = ed_status_seen(job, r);
    expected = ed_status_expected(job, r);
    check(seen[MZ_S_FALLBACK] === expected[MZ_S_FALLBACK] &&
          seen[MZ_S_ED_ITER+:8] === expected[MZ_S_ED_ITER+:8] &&
          seen[MZ_S_DECIDED_SUM+:32] === expected[MZ_S_DECIDED_SUM+:32] &&
          seen[MZ_S_APP_WRITES+:32] === expected[MZ_S_APP_WRITES+:32] &&
          seen[MZ_S_ITER+:8] === expected[MZ_S_ITER+:8],
          $sformatf("%s CB %0d early-decision fields\n  seen     %s\n  expected %s", job.describe(), r,
                    ed_status_text(seen), ed_status_text(expected)));
    ed_cbs_seen++;
    if (seen[MZ_S_DECIDED_SUM+:32] != 0) ed_cbs_decided++;
    if (seen[MZ_S_FALLBACK]) ed_cbs_fallback++;
    if (seen[MZ_S_PASS] && !seen[MZ_S_FALLBACK] && seen[MZ_S_ED_ITER+:8] != 0) ed_cbs_passed_early++;
  end
endfunction

function automatic void ed_check_all();
  foreach (host.jobs[j]) ed_check_job(host.jobs[j]);
  note($sformatf("early decision: %0d CB status records, %0d with decided bits, %0d fell back, %0d passed in the early-decision pass, %0d records with FALLBACK",
                 ed_cbs_seen, ed_cbs_decided, ed_cbs_fallback, ed_cbs_passed_early, ed_records_fallback));
endfunction

// A scenario the test was built for must have happened in the CB status the block wrote
function automatic void ed_require(mz_job job, int r, bit ok, string what);
  check(ok, $sformatf("%s CB %0d: %s not seen (%s)", job.describe(), r, what,
                      ed_status_text(ed_status_seen(job, r))));
endfunction

// Random early-decision settings for a job of the vectors
function automatic void ed_randomize(mz_job job);
  int app_max = (1 << (HARQ_W + 1)) - 1;
  job.set_field(MZ_D_ED_EN, 1, 1);
  job.set_field(MZ_D_ED_LIMIT, 8, $urandom_range(8, 1));
  job.set_field(MZ_D_T0, 10, $urandom_range(app_max, app_max / 8));
  job.set_field(MZ_D_TD, 8, $urandom_range(3, 0) == 0 ? $urandom_range(255, 0) : $urandom_range(31, 0));
  job.set_field(MZ_D_MAX_ITER, 8, $urandom_range(12, 1));
  job.set_field(MZ_D_TERM_EN, 1, $urandom_range(1, 0));
endfunction

// TESTS

// Early-decision jobs on four queues: a retransmission chain, a two-block job that passes
// early, a CRC mismatch and vectors given random thresholds
task automatic test_ed_queues();
  mz_job first;
  mz_job job;
  string names[4] = '{"top_small", "top_qm4", "top_c2_bg2", "top_harq_retx"};
  check_after_reset();
  for (int q = 0; q < 4; q++) setup_queue(q, 8, 8);
  first = load("top_ed_retx", 0);
  place(first, 1);
  run_job(first);
  for (int t = 1; t < 3; t++) begin
    job = load("top_ed_retx", t);
    place(job, 1);
    share_harq(job, first);
    run_job(job);
  end
  job = load("top_ed_c2", 0);
  place(job, 2);
  run_job(job);
  job = load("top_ed_crc_crcbad", 0);
  place(job, 0);
  run_job(job);
  for (int n = 0; n < 4; n++) begin
    job = load(names[n], 0);
    place(job, 3 - n);
    ed_randomize(job);
    run_job(job);
  end
  cbg_mix_wait();
  wait_all();
  ed_check_all();
  check(ed_cbs_decided > 0, "no code block decided a bit");
  check(ed_cbs_fallback > 0, "no code block fell back");
  check(ed_cbs_passed_early > 0, "no code block passed in the early-decision pass");
  check(ed_records_fallback > 0, "no completion record has FALLBACK");
endtask

// A codeword with a wrong CRC: the early-decision pass reaches a zero syndrome, the CRC
// mismatch ends it and the fallback decodes the rest of the cap (DR11). The same block with
// its CRC intact passes in the early-decision pass.
task automatic test_ed_crc_fallback();
  mz_job good;
  mz_job bad;
  mz_job last;
  mz_job mismatched[2];
  logic [127:0] status;
  setup_queue(0);
  good = load("top_ed_crc", 0);
  place(good, 0);
  run_job(good);
  bad = load("top_ed_crc_crcbad", 0);
  place(bad, 0);
  run_job(bad);

  // Termination off: the fallback runs every iteration left
  last = load("top_ed_crc_crcbad", 0);
  place(last, 0);
  last.set_field(MZ_D_TERM_EN, 1, 0);
  run_job(last);
  wait_all();
  ed_check_all();
  mismatched = '{bad, last};
  status = ed_status_seen(good, 0);
  ed_require(good, 0, status[MZ_S_PASS] && !status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] != 0,
             "a pass in the early-decision pass");
  foreach (mismatched[i]) begin
    status = ed_status_seen(mismatched[i], 0);
    ed_require(mismatched[i], 0, status[MZ_S_SYN_ZERO] && !status[MZ_S_CRC_OK] && status[MZ_S_FALLBACK] &&
               status[MZ_S_ED_ITER+:8] != 0 && status[MZ_S_ED_ITER+:8] < status[MZ_S_ITER+:8],
               "a zero syndrome with a CRC mismatch and a fallback");
    check(mismatched[i].seen_cpl[MZ_C_FALLBACK], $sformatf("%s: record without FALLBACK", mismatched[i].describe()));
  end
  status = ed_status_seen(last, 0);
  ed_require(last, 0, status[MZ_S_ITER+:8] == last.field(MZ_D_MAX_ITER, 8), "the cap reached with termination off");
endtask

// The early-decision pass ends at its limit: with iterations left the block falls back,
// continues from its APP values and passes, and with the limit equal to the cap it ends
// without a fallback
task automatic test_ed_limit();
  mz_job room;
  mz_job none;
  logic [127:0] status;
  setup_queue(0);
  setup_queue(3);
  room = load("top_ed_limit", 0);
  place(room, 3);
  run_job(room);
  none = load("top_ed_limit", 0);
  place(none, 0);
  none.set_field(MZ_D_MAX_ITER, 8, none.field(MZ_D_ED_LIMIT, 8));
  run_job(none);
  wait_all();
  ed_check_all();
  for (int r = 0; r < room.cbs(); r++) begin
    status = ed_status_seen(room, r);
    ed_require(room, r, status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] == room.field(MZ_D_ED_LIMIT, 8) &&
               status[MZ_S_ITER+:8] > status[MZ_S_ED_ITER+:8] && status[MZ_S_PASS] &&
               status[MZ_S_DECIDED_SUM+:32] != 0, "a fallback at the limit after decided bits, then a pass");
    status = ed_status_seen(none, r);
    ed_require(none, r, !status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] == none.field(MZ_D_ED_LIMIT, 8) &&
               status[MZ_S_ITER+:8] == none.field(MZ_D_MAX_ITER, 8), "the limit at the cap without a fallback");
  end
  check(room.seen_cpl[MZ_C_FALLBACK] && !none.seen_cpl[MZ_C_FALLBACK], "record FALLBACK bits");
endtask

// Abort of a block inside its early-decision pass or inside its fallback. The block cannot be
// watched from the ports, so a first run of the same job gives the decode time, and the abort
// comes half that time after the last LLR beat: past the one-iteration pass of the fallback
// case, and inside the pass that takes the whole cap in the other. The cap is lowered from the
// vector's 16 to 6, which still leaves several iterations on each side of the abort.
task automatic test_ed_abort(string when);
  mz_job reference;
  mz_job victim;
  mz_job retx;
  mz_job job;
  logic [127:0] status;
  longint unsigned span;
  bit [31:0] data;
  int cap;
  int limit;
  setup_queue(0);
  setup_queue(1);
  reference = load("top_ed_long", 0);
  cap = 6;
  limit = when == "pass" ? cap : 1;
  place(reference, 1);
  reference.set_field(MZ_D_MAX_ITER, 8, cap);
  reference.set_field(MZ_D_ED_LIMIT, 8, limit);
  run_job(reference);
  wait_done(reference);
  wait_cycles(50);
  ed_check_job(reference);
  status = ed_status_seen(reference, 0);
  if (when == "pass")
    ed_require(reference, 0, !status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] == cap &&
               status[MZ_S_DECIDED_SUM+:32] != 0, "decided bits in an early-decision pass over the whole cap");
  else
    ed_require(reference, 0, status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] == 1 && status[MZ_S_ITER+:8] == cap,
               "one early-decision iteration and a fallback over the rest of the cap");
  span = reference.done_cycle - reference.last_beat_cycle;
  note($sformatf("reference decode: %0d cycles from the last LLR beat to the record", span));

  retransmission("top_full_rv2", 0, 1, retx);
  victim = load("top_ed_long", 0);
  place(victim, 1);
  victim.set_field(MZ_D_MAX_ITER, 8, cap);
  victim.set_field(MZ_D_ED_LIMIT, 8, limit);
  victim.outcome = OUTCOME_ABORT;
  run_job(victim);
  run_job(retx);
  while (victim.packets_sent == 0) @(posedge clk);
  wait_cycles(int'(span / 2));
  check(!victim.done, "the job completed before the abort");
  note($sformatf("abort of queue 1 in the %s", when == "pass" ? "early-decision pass" : "fallback"));
  set_queue_enable(1, 1, 1);
  wait_done(victim);
  wait_done(retx);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  wait_cycles(100);

  restart_queue(1);
  job = load("top_ed_crc", 0);
  place(job, 1);
  run_job(job);
  wait_done(job);
  ed_check_job(job);
  note($sformatf("queue 1 restarted after the abort, %s done", job.describe()));
  check_counters_at_end = 0;
endtask

// Random retransmission chains over four queues, half of the jobs with early decision
task automatic test_ed_random_mix();
  string names[$] = '{"top_small", "top_c2_bg2", "top_qm1", "top_qm6", "top_rv_chain", "top_lbrm_odd",
                      "top_zc2_bg1", "top_zc2_bg2", "top_harq_retx", "top_ed_retx", "top_ed_crc",
                      "top_ed_crc_crcbad"};
  int transmissions[$] = '{1, 2, 1, 1, 4, 2, 2, 1, 3, 3, 1, 1};
  int rounds = 8;
  void'($value$plusargs("ROUNDS=%d", rounds));
  add_drawn_jobs(names, transmissions);
  for (int q = 0; q < 4; q++) setup_queue(q, 8, 4);
  for (int n = 0; n < rounds; n++) begin
    int pick = $urandom_range(names.size() - 1, 0);
    int q = $urandom_range(3, 0);
    bit early = $urandom_range(1, 0);
    mz_job first;
    if (cbg_mix_name(names[pick])) begin
      cbg_mix_start(names[pick], transmissions[pick], q);
      continue;
    end
    first = load(names[pick], 0);
    place(first, q);
    if (early) ed_randomize(first);
    soft_draw(first, 0);
    run_job(first);
    for (int t = 1; t < transmissions[pick]; t++) begin
      mz_job job = load(names[pick], t);
      place(job, q);
      share_harq(job, first);
      if (early) ed_randomize(job);
      soft_draw(job, t);
      run_job(job);
    end
    if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(3000, 0));
  end

  // A job that always reaches a decision and a fallback, whatever the draws, with soft output
  begin
    mz_job job = load("top_ed_crc_crcbad", 0);
    place(job, 0);
    soften(job);
    run_job(job);
  end
  cbg_mix_wait();
  wait_all();
  ed_check_all();
  check(ed_cbs_decided > 0, "no code block decided a bit");
  check(ed_cbs_fallback > 0, "no code block fell back");
  soft_require_mix();
endtask

// Bits re-enabled by the engines' checkers, before a fallback or in all
function automatic longint unsigned ed_reenables(bit pass_only);
  longint unsigned total = 0;
`ifndef MZ_LOOPBACK
`ifndef MZ_GLS
  for (int e = 0; e < NUM_ENGINES; e++) total += pass_only ? engine_pass_reenables[e] : engine_reenables[e];
`endif
`endif
  return total;
endfunction

// Noisy LLRs at a threshold of 10 and no rise: bits are decided and re-enabled by unsatisfied checks in
// the pass, the pass ends at ED_LIMIT, and the fallback that continues from it uses up the cap
// without a pass
task automatic test_ed_reenable_cap();
  mz_job job;
  logic [127:0] status;
  longint unsigned at_start;
  longint unsigned all_at_start;
  longint unsigned reenables;
  setup_queue(0);
  at_start = ed_reenables(1);
  all_at_start = ed_reenables(0);
  job = load("top_ed_reenable_cap", 0);
  place(job, 0);
  run_job(job);
  wait_done(job);
  ed_check_job(job);
  reenables = ed_reenables(1) - at_start;
  status = ed_status_seen(job, 0);
  note($sformatf("%0d re-enables in the early-decision pass and %0d in all, %0d early-decision and %0d fallback iterations",
                 reenables, ed_reenables(0) - all_at_start, status[MZ_S_ED_ITER+:8],
                 status[MZ_S_ITER+:8] - status[MZ_S_ED_ITER+:8]));
  check(reenables > 0, "no bit re-enabled by the checker's count in the early-decision pass");
  ed_require(job, 0, status[MZ_S_FALLBACK] && !status[MZ_S_PASS] &&
             status[MZ_S_ED_ITER+:8] == job.field(MZ_D_ED_LIMIT, 8) &&
             status[MZ_S_ITER+:8] == job.field(MZ_D_MAX_ITER, 8) && status[MZ_S_DECIDED_SUM+:32] != 0,
             "decided bits, a fallback at ED_LIMIT and the cap used up without a pass");
  check(job.seen_cpl[MZ_C_FALLBACK], $sformatf("%s: record without FALLBACK", job.describe()));
endtask

// Latency of a block whose early-decision pass ends at its limit, so that the fallback
// continues over the iterations left of the cap of 8
task automatic test_perf_latency_ed(bit soft_output = 0);
  mz_job job;
  logic [127:0] status;
  longint unsigned latency;
  int area;
  longint unsigned mark = soft_bytes_compared();
  perf_latency_setup();
  retransmission("top_ed_latency", 0, 1, job);
  if (soft_output) soft_on(job);
  run_job(job);
  area = watch_job(job);
  wait_done(job);
  ed_check_job(job);
  status = ed_status_seen(job, 0);
  ed_require(job, 0, status[MZ_S_FALLBACK] && status[MZ_S_ED_ITER+:8] == job.field(MZ_D_ED_LIMIT, 8) &&
             status[MZ_S_ITER+:8] == 8, "the limit reached and a fallback to the cap of 8");
  if (soft_output) begin
    wait_cycles(10);
    void'(latency_report("with early decision and soft output", job, area));
    require_soft_compared("latency with early decision and soft output", mark, '{job});
    return;
  end
  latency = ddr.last_b_cycle[0] - job.last_beat_cycle;
  check(ddr.last_b_addr[0] == host.cq_base[0] + 64 * job.sq_index,
        "last queue-0 response is not the completion record's");
  $display("PERF latency with early decision: %0d cycles from the last LLR beat to the completion record's response, %0d early-decision and %0d fallback iterations (target 6000): %s",
           latency, status[MZ_S_ED_ITER+:8], status[MZ_S_ITER+:8] - status[MZ_S_ED_ITER+:8],
           latency <= 6000 ? "met" : "MISSED");
  check(latency <= 6000, $sformatf("latency %0d cycles above the 6000-cycle target", latency));
endtask

task automatic run_test_ed(string name, output bit found);
  found = 1;
  case (name)
    "ed_queues": test_ed_queues();
    "ed_crc_fallback": test_ed_crc_fallback();
    "ed_limit": test_ed_limit();
    "ed_reenable_cap": test_ed_reenable_cap();
    "ed_abort_pass": test_ed_abort("pass");
    "ed_abort_fallback": test_ed_abort("fallback");
    "ed_random_mix": test_ed_random_mix();
    "perf_latency_ed": test_perf_latency_ed();
    "perf_latency_ed_soft": test_perf_latency_ed(1);
    default: found = 0;
  endcase
endtask
