// Top-level tests of encode jobs with code-block groups

// CBG ENCODE JOBS

localparam int CBG_TAIL_BYTES = 192;  // bytes past ceil(G/8) that must keep their values

byte cbg_tail[int][$];  // bytes placed past each job's output, by job index

// Scheduled blocks of a job, in index order, by the grouping of the model
function automatic void cbg_scheduled(mz_job job, output int blocks[$]);
  int c = job.cbs();
  int n = int'(job.field(MZ_D_CBG_MAX, 4));
  int cbgti = int'(job.field(MZ_D_CBGTI, 8));
  blocks.delete();
  for (int r = 0; r < c; r++)
  if (!job.field(MZ_D_CBG_EN, 1) || cbgti[mz_dpi_cbg_group(c, n, r)]) blocks.push_back(r);
endfunction

function automatic int cbg_count(mz_job job);
  int blocks[$];
  cbg_scheduled(job, blocks);
  return blocks.size();
endfunction

// E of scheduled block j, and the first output bit of j
function automatic int cbg_e(mz_job job, int j);
  return j < int'(job.field(MZ_D_EA_COUNT, 8)) ? int'(job.field(MZ_D_EA, 16)) :
      int'(job.field(MZ_D_EB, 16));
endfunction

function automatic longint unsigned cbg_first_bit(mz_job job, int j);
  longint unsigned first = 0;
  for (int i = 0; i < j; i++) first += cbg_e(job, i);
  return first;
endfunction

// CBG fields, and EA, EB and EA_COUNT of G bits over the scheduled blocks
function automatic void cbg_set(mz_job job, int n, int cbgti, int g);
  int qm = int'(job.field(MZ_D_QM, 4));
  int scheduled;
  int symbols;
  job.set_field(MZ_D_CBG_EN, 1, 1);
  job.set_field(MZ_D_CBG_MAX, 4, n);
  job.set_field(MZ_D_CBGTI, 8, cbgti);
  scheduled = cbg_count(job);
  if (scheduled == 0) return;
  symbols = g / qm;
  job.set_field(MZ_D_EA_COUNT, 8, scheduled - symbols % scheduled);
  job.set_field(MZ_D_EA, 16, qm * (symbols / scheduled));
  job.set_field(MZ_D_EB, 16, qm * ((symbols + scheduled - 1) / scheduled));
endfunction

// An encode job of C blocks of PAYLOAD bytes each, outside the segmentation of TS 38.212 section
// 5.2.2, so that a few blocks can be small: KP is the payload and its CRC, and TBS takes what the
// TB CRC leaves. Every check of the descriptor still holds.
function automatic mz_job cbg_small_job(string name, int bg, int zc, int c, int payload, int qm,
                                        int rv);
  mz_job job = new();
  int bits = 8 * c * payload;
  int crc_cb = c > 1 ? 24 : 0;
  int tbs = bits - 24 > 3824 ? bits - 24 : bits - 16;
  int k = (bg == 1 ? 22 : 10) * zc;
  if (tbs <= 0 || (tbs > 3824) != (bits - 24 > 3824) || 8 * payload + crc_cb > k)
    $fatal(1, "CBG job %s: %0d blocks of %0d bytes do not fit Zc %0d", name, c, payload, zc);
  job.name = name;
  job.index = ++job_counter;
  job.desc = '0;
  job.set_field(MZ_D_OP, 2, 1);
  job.set_field(MZ_D_BG, 1, bg - 1);
  job.set_field(MZ_D_ZC, 9, zc);
  job.set_field(MZ_D_C, 8, c);
  job.set_field(MZ_D_KP, 16, 8 * payload + crc_cb);
  job.set_field(MZ_D_K, 16, k);
  job.set_field(MZ_D_F, 16, k - 8 * payload - crc_cb);
  job.set_field(MZ_D_NCB, 16, (bg == 1 ? 66 : 50) * zc);
  job.set_field(MZ_D_TBS, 24, tbs);
  job.set_field(MZ_D_QM, 4, qm);
  job.set_field(MZ_D_RV, 2, rv);
  for (int i = 0; i < (tbs / 8 + 63) / 64 * 64; i++) job.tb_in.push_back(8'($urandom()));
  return job;
endfunction

// Places the job, predicts it, and fills its output with the complement of the expected bytes
// and the bytes past it with random ones before the doorbell, so that a byte left unwritten or
// written past ceil(G/8) shows
task automatic cbg_submit(mz_job job, int queue);
  int out_bytes = int'((cbg_first_bit(job, cbg_count(job)) + 7) / 8);
  byte tail[$];
  place_encode(job, queue);
  job.set_field(MZ_D_OUT_ADDR, 64, alloc(out_bytes + CBG_TAIL_BYTES));
  host.submit(job, 0);
  foreach (job.exp_out[i]) ddr.write_byte(job.out_addr() + i, ~job.exp_out[i]);
  for (int i = 0; i < CBG_TAIL_BYTES; i++) begin
    byte value = 8'($urandom());
    ddr.write_byte(job.out_addr() + job.exp_out.size() + i, value);
    tail.push_back(value);
  end
  cbg_tail[job.index] = tail;
  if (job.exp_desc_err == 0)
    check(job.exp_out.size() == out_bytes && job.exp_cpl[MZ_C_CB_PASSED+:8] == cbg_count(job),
          $sformatf("%s: the model writes %0d bytes of %0d blocks, the test expects %0d of %0d",
                    job.describe(), job.exp_out.size(), job.exp_cpl[MZ_C_CB_PASSED+:8],
                    out_bytes, cbg_count(job)));
  host.doorbell(queue);
endtask

// Bytes past ceil(G/8) as placed; the output itself is compared by the host with the record
function automatic void cbg_check_tail(mz_job job);
  int changed = 0;
  longint unsigned first = job.out_addr() + job.exp_out.size();
  byte tail[$] = cbg_tail[job.index];
  foreach (tail[i])
  if (ddr.read_byte(first + i) !== tail[i]) begin
    if (changed < 4)
      fail($sformatf("%s: byte %0d past the output (at %h) changed to %h from %h", job.describe(),
                     job.exp_out.size() + i, first + i, ddr.read_byte(first + i), tail[i]));
    changed++;
  end
  check(job.done, $sformatf("%s: no record", job.describe()));
endfunction

// Input bursts of a job in the port log
function automatic int cbg_input_reads(mz_job job);
  int reads = 0;
  foreach (dl_ar_addr[i])
  if (dl_ar_addr[i] >= job.in_addr() && dl_ar_addr[i] < job.in_addr() + job.tb_in.size()) reads++;
  return reads;
endfunction

// First write of a 16-byte granule, 0 when it was not written
function automatic longint unsigned cbg_granule_cycle(longint unsigned addr);
  return ddr.granule_written.exists(addr >> 4) ? ddr.granule_written[addr>>4] : 0;
endfunction

// Blocks of a job, for the log
function automatic string cbg_text(mz_job job);
  int blocks[$];
  cbg_scheduled(job, blocks);
  return $sformatf("C %0d N %0d CBGTI %0b blocks %p", job.cbs(), job.field(MZ_D_CBG_MAX, 4),
                   job.field(MZ_D_CBGTI, 8), blocks);
endfunction

// Random CBG fields on an encode job of the random mix, G kept at about the same bits per block
function automatic mz_job cbg_draw(mz_job job);
  int n_values[4] = '{2, 4, 6, 8};
  int c = job.cbs();
  int qm = int'(job.field(MZ_D_QM, 4));
  int n;
  int m;
  int cbgti;
  int g;
  if ($urandom_range(1, 0)) return job;
  n = n_values[$urandom_range(3, 0)];
  m = n < c ? n : c;
  cbgti = $urandom_range((1 << m) - 1, 1);
  job.set_field(MZ_D_CBG_EN, 1, 1);
  job.set_field(MZ_D_CBG_MAX, 4, n);
  job.set_field(MZ_D_CBGTI, 8, cbgti);
  g = qm * int'(longint'(job.g() / qm) * cbg_count(job) / c);
  if (g < qm * cbg_count(job)) g = qm * cbg_count(job);
  cbg_set(job, n, cbgti, g);
  job.name = $sformatf("%s cbg %s", job.name, cbg_text(job));
  $display("ENC CBG MIX: %s, G %0d", job.name, g);
  return job;
endfunction

// TESTS

// A middle group, the last group and all groups but the first left out, with M1 = 0 and M1 > 0,
// the two jobs of review row DR21 on queue 1, a job of the segmentation of TS 38.212, every group
// carried, and the descriptor codes 13 to 16 in their place
task automatic test_enc_cbg();
  mz_job jobs[$];
  mz_job job;
  string what[6] = '{"CBG_MAX 3", "CBGTI 0", "CBGTI bit 4 with M 4", "EA_COUNT above C'",
                     "EA not a multiple of QM, CBG_MAX 5", "TBS wrong, CBGTI 0"};
  int codes[6] = '{13, 14, 15, 16, 13, 5};
  dl_start();
  setup_queue(0);
  setup_queue(1);
  setup_queue(2);

  job = cbg_small_job("c10 n4 middle out", 2, 16, 10, 12, 2, 1);
  cbg_set(job, 4, 4'b1101, 2 * (7 * 150 + 3));
  jobs.push_back(job);
  job = cbg_small_job("c8 n4 m1=0 middle out", 1, 4, 8, 6, 4, 0);
  cbg_set(job, 4, 4'b1011, 4 * (6 * 40 + 1));
  jobs.push_back(job);
  job = cbg_small_job("c6 n4 last out", 1, 8, 6, 16, 4, 2);
  cbg_set(job, 4, 4'b0111, 4 * (4 * 90 + 2));
  jobs.push_back(job);
  job = cbg_small_job("c10 n4 first only", 2, 16, 10, 12, 6, 3);
  cbg_set(job, 4, 4'b0001, 6 * (3 * 70 + 1));
  jobs.push_back(job);
  job = cbg_small_job("c8 n8 m1=0 first only", 2, 24, 8, 20, 1, 0);
  cbg_set(job, 8, 8'b0000_0001, 700);
  jobs.push_back(job);
  job = cbg_small_job("c5 n4 all groups", 2, 16, 5, 12, 2, 0);
  cbg_set(job, 4, 4'b1111, 2 * (5 * 120 + 2));
  jobs.push_back(job);
  foreach (jobs[i]) cbg_submit(jobs[i], i % 2 == 0 ? 0 : 2);

  // Review row DR21, and a standard segmentation with the first group left out
  job = cbg_small_job("dr21 c4 n4 0b1001", 2, 16, 4, 8, 2, 0);
  cbg_set(job, 4, 4'b1001, 2 * 2 * 150);
  jobs.push_back(job);
  cbg_submit(job, 1);
  job = cbg_small_job("dr21 c4 n4 0b0001", 2, 16, 4, 8, 2, 0);
  cbg_set(job, 4, 4'b0001, 2 * 150);
  jobs.push_back(job);
  cbg_submit(job, 1);
  job = encode_job("bg2 c3 n2 first out", 2, 7632, 2, 6000, 2);
  cbg_set(job, 2, 2'b10, 6002);
  jobs.push_back(job);
  cbg_submit(job, 2);
  wait_all();
  foreach (jobs[i]) begin
    $display("ENC CBG: %s: %s, G %0d, status %0d, %0d output bytes compared", jobs[i].name,
             cbg_text(jobs[i]), jobs[i].exp_g, jobs[i].seen_cpl[MZ_C_STATUS+:8],
             jobs[i].exp_out.size());
    check(jobs[i].exp_status == MZ_ST_OK && jobs[i].exp_desc_err == 0, $sformatf(
          "%s: the model gives status %0d code %0d", jobs[i].describe(), jobs[i].exp_status,
          jobs[i].exp_desc_err));
    cbg_check_tail(jobs[i]);
  end

  // Descriptor codes 13 to 16 after code 5 and ahead of code 6
  for (int n = 0; n < 6; n++) begin
    job = cbg_small_job(what[n], 2, 16, 10, 12, 2, 0);
    cbg_set(job, 4, 4'b0011, 2 * 6 * 150);
    case (n)
      0: job.set_field(MZ_D_CBG_MAX, 4, 3);
      1: job.set_field(MZ_D_CBGTI, 8, 0);
      2: job.set_field(MZ_D_CBGTI, 8, 8'h13);
      3: job.set_field(MZ_D_EA_COUNT, 8, 7);
      4: begin
        job.set_field(MZ_D_CBG_MAX, 4, 5);
        job.set_field(MZ_D_EA, 16, 151);
      end
      default: begin
        job.set_field(MZ_D_CBGTI, 8, 0);
        job.set_field(MZ_D_TBS, 24, job.tbs() + 8);
      end
    endcase
    cbg_submit(job, 0);
    check(job.exp_desc_err == codes[n], $sformatf("%s: the model gives code %0d, the specification %0d",
                                                  job.describe(), job.exp_desc_err, codes[n]));
    wait_done(job);
    if (!job.done) continue;
    check(job.seen_cpl[MZ_C_DESC_ERR+:8] == codes[n], $sformatf(
          "%s: DESC_ERR %0d, expected %0d", job.describe(), job.seen_cpl[MZ_C_DESC_ERR+:8], codes[n]));
    check(output_bursts(job) == 0, $sformatf("%s: refused, yet its output was written", job.describe()));
  end
  dl_finish();
endtask

// A queue-0 job preempts a queue-1 CBG job whose blocks 1 to 4 are left out. It is posted once the
// CBG job has begun to read its input, so that its job event comes while block 0 is in the encoder
// and the next code-block boundary is a block that is not scheduled. Then a queue-2 CBG job is
// aborted at its first input read: the boundary after block 0 is again a block left out, so
// block 5 writes nothing and the record has status 3.
task automatic test_enc_cbg_preempt_abort();
  mz_job long_job;
  mz_job urgent;
  mz_job aborted;
  mz_job after;
  int jobs[$];
  int blocks[$];
  longint unsigned cycles[$];
  longint unsigned starts[$];
  longint unsigned long_first;
  longint unsigned long_last;
  longint unsigned urgent_first;
  longint unsigned urgent_last;
  longint unsigned event_cycle;
  longint unsigned block5_byte;
  longint unsigned block5_cycle;
  longint unsigned abort_cycle;
  int long_bursts;
  int urgent_bursts;
  int first_urgent;
  int started_after;
  int waited;
  int kept;
  int block0_written;
  bit [31:0] data;

  dl_start();
  setup_queue(0);
  setup_queue(1);
  setup_queue(2);

  // PREEMPTION
  // Blocks 0, 5, 6 and 7 are scheduled; block 0 is long and the rest short
  long_job = cbg_small_job("q1 c8 blocks 0 5 6 7", 1, 384, 8, 1000, 2, 0);
  long_job.set_field(MZ_D_CBG_EN, 1, 1);
  long_job.set_field(MZ_D_CBG_MAX, 4, 8);
  long_job.set_field(MZ_D_CBGTI, 8, 8'b1110_0001);
  long_job.set_field(MZ_D_EA_COUNT, 8, 1);
  long_job.set_field(MZ_D_EA, 16, 24000);
  long_job.set_field(MZ_D_EB, 16, 3000);
  cbg_submit(long_job, 1);
  waited = 0;
  while (cbg_input_reads(long_job) == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(waited <= 20000, "the CBG job read no input");
  urgent = encode_job("urgent q0", 2, 1512, 4, 2400, 1);
  cbg_submit(urgent, 0);
  wait_done(urgent);
  wait_done(long_job);

  output_span(long_job, long_first, long_last, long_bursts);
  output_span(urgent, urgent_first, urgent_last, urgent_bursts);
  $display("ENC CBG PREEMPT: %s, output AW from %0d to %0d; queue-0 job from %0d to %0d",
           cbg_text(long_job), long_first, long_last, urgent_first, urgent_last);
  check(urgent.done_cycle < long_job.done_cycle, "the queue-0 job did not complete first");
  check(long_first < urgent_first && urgent_last < long_last,
        "the queue-0 job's output was not written inside the CBG job's");

  // Where the queue-0 output fell in the CBG job's: after block 0, at the blocks left out, and
  // ahead of block 5. This is the case the test is for, not a rule of the block, which may have
  // begun one further block when the queue-0 job came.
  block5_byte = (cbg_first_bit(long_job, 1) + 127) / 128 * 16;
  block5_cycle = cbg_granule_cycle(long_job.out_addr() + block5_byte);
  $display("ENC CBG PREEMPT: first granule of block 5 alone written at %0d", block5_cycle);
  check(block5_cycle > urgent_last, $sformatf(
        "case not reached: the queue-0 job's output (to cycle %0d) did not come ahead of block 5 (cycle %0d)",
        urgent_last, block5_cycle));

  // Blocks of the CBG job begun after the queue-0 job event, from the column probe
  enc_headers(jobs, blocks, cycles);
  starts = mz_host::enc_header_start;
  event_cycle = mz_host::enc_job_event.exists(urgent.out_addr()) ?
      mz_host::enc_job_event[urgent.out_addr()] : 0;
  first_urgent = -1;
  foreach (jobs[i]) if (first_urgent < 0 && header_queue(jobs[i]) == 0) first_urgent = i;
  started_after = 0;
  foreach (jobs[i]) begin
    if (header_queue(jobs[i]) != 1) continue;
    if (first_urgent >= 0 && i < first_urgent && starts[i] > event_cycle) started_after++;
    $display("ENC CBG PREEMPT: queue-1 header of block %0d at %0d, first column at %0d", blocks[i],
             cycles[i], starts[i]);
  end
  $display("ENC CBG PREEMPT: queue-0 job event at %0d, %0d CBG blocks begun after it", event_cycle,
           started_after);
  check(event_cycle != 0 && first_urgent >= 0, "no job event or header seen for the queue-0 job");
  check(started_after <= 1, $sformatf("%0d CBG blocks begun after the queue-0 job event, at most one may be",
                                      started_after));
  cbg_check_tail(long_job);
  cbg_check_tail(urgent);

  // ABORT
  // Blocks 0 and 5 are scheduled. The abort is written at the first input read of block 0, which
  // the loader has then begun; it begins block 1 only after block 0's first column, so the next
  // boundary is block 1, which is not scheduled.
  aborted = cbg_small_job("q2 c6 blocks 0 5", 1, 384, 6, 1000, 2, 0);
  aborted.set_field(MZ_D_CBG_EN, 1, 1);
  aborted.set_field(MZ_D_CBG_MAX, 4, 6);
  aborted.set_field(MZ_D_CBGTI, 8, 8'b10_0001);
  aborted.set_field(MZ_D_EA_COUNT, 8, 1);
  aborted.set_field(MZ_D_EA, 16, 30000);
  aborted.set_field(MZ_D_EB, 16, 3000);
  aborted.outcome = OUTCOME_ABORT;
  cbg_submit(aborted, 2);
  waited = 0;
  while (cbg_input_reads(aborted) == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  abort_cycle = cycle;
  set_queue_enable(2, 1, 1);
  $display("ENC CBG ABORT: ABORT write begun at %0d, answered at %0d", abort_cycle, cycle);
  wait_done(aborted);
  poll(host.qreg(2, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  foreach (dl_ar_addr[i])
  if (dl_ar_addr[i] >= aborted.in_addr() && dl_ar_addr[i] < aborted.in_addr() + aborted.tb_in.size())
    $display("ENC CBG ABORT: input read at %0d of bytes %0d to %0d", dl_ar_cycle[i],
             dl_ar_addr[i] - aborted.in_addr(), dl_ar_addr[i] - aborted.in_addr() + 64 * dl_ar_beats[i] - 1);

  // Block 5's bytes, past the last byte holding a bit of block 0, keep what was placed
  block5_byte = (cbg_first_bit(aborted, 1) + 7) / 8;
  kept = 0;
  for (longint unsigned i = block5_byte; i < aborted.exp_out.size(); i++)
  if (ddr.read_byte(aborted.out_addr() + i) === ~aborted.exp_out[i]) kept++;
  block0_written = 0;
  for (longint unsigned i = 0; i < block5_byte; i++)
  if (ddr.read_byte(aborted.out_addr() + i) !== ~aborted.exp_out[i]) block0_written++;
  $display("ENC CBG ABORT: %s, abort at %0d, record status %0d; %0d of %0d bytes of block 0 written, %0d of %0d bytes of block 5 kept",
           cbg_text(aborted), abort_cycle, aborted.seen_cpl[MZ_C_STATUS+:8], block0_written,
           block5_byte, kept, aborted.exp_out.size() - block5_byte);
  foreach (dl_aw_addr[i])
  if (in_output(aborted, dl_aw_addr[i]))
    $display("ENC CBG ABORT: output AW at %0d to byte %0d, response at %0d", dl_aw_cycle[i],
             dl_aw_addr[i] - aborted.out_addr(), response_cycle(i));
  enc_headers(jobs, blocks, cycles);
  foreach (jobs[i])
  if (header_queue(jobs[i]) == 2 && cycles[i] >= dl_start_cycle)
    $display("ENC CBG ABORT: queue-2 header of block %0d at %0d, first column at %0d", blocks[i],
             cycles[i], mz_host::enc_header_start[i]);
  check(block0_written != 0, "case not reached: the aborted job wrote nothing, so the abort came before block 0");
  check(aborted.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED, "the aborted job's status is not 3");
  check(kept == aborted.exp_out.size() - block5_byte, $sformatf(
        "%0d bytes of block 5 written, which comes after the boundary of the abort",
        aborted.exp_out.size() - block5_byte - kept));
  cbg_check_tail(aborted);

  restart_queue(2);
  after = cbg_small_job("q2 after abort", 2, 16, 4, 8, 2, 0);
  cbg_set(after, 4, 4'b1001, 2 * 2 * 150);
  cbg_submit(after, 2);
  wait_done(after);
  cbg_check_tail(after);
  dl_finish();
endtask

task automatic run_test_cbg_dl(string name, output bit found);
  found = 1;
  case (name)
    "enc_cbg": test_enc_cbg();
    "enc_cbg_preempt_abort": test_enc_cbg_preempt_abort();
    default: found = 0;
  endcase
endtask
