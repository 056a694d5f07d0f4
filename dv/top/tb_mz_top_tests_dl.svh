// Top-level tests of encode jobs

// ENCODE JOBS

int unsigned dl_blocks_at_start;
longint unsigned dl_start_cycle;
bit dl_aw_watching;
longint unsigned dl_aw_addr[$];
longint unsigned dl_aw_cycle[$];
int dl_aw_id[$];
int dl_b_id[$];
longint unsigned dl_b_cycle[$];
longint unsigned dl_ar_addr[$];
longint unsigned dl_ar_cycle[$];
int dl_ar_beats[$];

// An encode job over TBS random bits: BG 1 or 2, G output bits over NCB (0 for N). The rest of the
// last input beat holds random bytes, which the encoder must not take as transport block bits.
function automatic mz_job encode_job(string name, int bg, int tbs, int qm, int g, int rv,
                                     int ncb = 0);
  mz_job job = new();
  int c = mz_dpi_segment(tbs, bg - 1, 0);
  int zc = mz_dpi_segment(tbs, bg - 1, 3);
  int symbols = g / qm;
  int bytes = tbs / 8;
  if (c < 1 || zc < 2 || g % qm != 0)
    $fatal(1, "encode job %s: TBS %0d on BG%0d does not split, or G %0d is not a multiple of Qm",
           name, tbs, bg, g);
  job.name = name;
  job.index = ++job_counter;
  job.desc = '0;
  job.set_field(MZ_D_OP, 2, 1);
  job.set_field(MZ_D_BG, 1, bg - 1);
  job.set_field(MZ_D_ZC, 9, zc);
  job.set_field(MZ_D_C, 8, c);
  job.set_field(MZ_D_KP, 16, mz_dpi_segment(tbs, bg - 1, 1));
  job.set_field(MZ_D_K, 16, mz_dpi_segment(tbs, bg - 1, 2));
  job.set_field(MZ_D_F, 16, mz_dpi_segment(tbs, bg - 1, 4));
  job.set_field(MZ_D_NCB, 16, ncb != 0 ? ncb : (bg == 1 ? 66 : 50) * zc);
  job.set_field(MZ_D_TBS, 24, tbs);
  job.set_field(MZ_D_EA_COUNT, 8, c - symbols % c);
  job.set_field(MZ_D_EA, 16, qm * (symbols / c));
  job.set_field(MZ_D_EB, 16, qm * ((symbols + c - 1) / c));
  job.set_field(MZ_D_QM, 4, qm);
  job.set_field(MZ_D_RV, 2, rv);
  for (int i = 0; i < (bytes + 63) / 64 * 64; i++) job.tb_in.push_back(8'($urandom()));
  return job;
endfunction

// Queue, buffers, and random values in the fields an encode job does not use
function automatic void place_encode(mz_job job, int queue);
  job.queue = queue;
  job.set_field(MZ_D_TAG, 8, $urandom_range(255, 0));
  job.set_field(MZ_D_COOKIE, 16, $urandom_range(16'hFFFF, 0));
  job.set_field(MZ_D_IN_ADDR, 64, alloc(job.tb_in.size()));
  job.set_field(MZ_D_OUT_ADDR, 64, alloc((job.g() + 7) / 8));
  job.set_field(MZ_D_HARQ_ADDR, 64, 64'h0000_0F00_0000_0000 + 64 * $urandom_range(1 << 20, 0));
  job.set_field(MZ_D_CBS_ADDR, 64, 64'h0000_0F80_0000_0000 + 64 * $urandom_range(1 << 20, 0));
  job.set_field(MZ_D_NEW_DATA, 1, $urandom_range(1, 0));
  job.set_field(MZ_D_HARQ_EN, 1, $urandom_range(1, 0));
  job.set_field(MZ_D_TERM_EN, 1, $urandom_range(1, 0));
  job.set_field(MZ_D_ED_EN, 1, $urandom_range(1, 0));
  job.set_field(MZ_D_MAX_ITER, 8, $urandom_range(255, 0));
  job.set_field(MZ_D_ED_LIMIT, 8, $urandom_range(255, 0));
  job.set_field(MZ_D_COVER_COLS, 7, $urandom_range(127, 0));
  job.set_field(MZ_D_OFFSET, 3, $urandom_range(7, 0));
  job.set_field(MZ_D_T0, 10, $urandom_range(1023, 0));
  job.set_field(MZ_D_TD, 8, $urandom_range(255, 0));
endfunction

task automatic run_encode(mz_job job, int queue, bit ring_doorbell = 1);
  place_encode(job, queue);
  host.submit(job, ring_doorbell);
endtask

function automatic int unsigned enc_blocks_checked();
  return mz_host::enc_blocks_checked;
endfunction

// Code-block headers the encoder handed over, as job ids in order
function automatic void enc_headers(output int jobs[$], output int blocks[$],
                                    output longint unsigned cycles[$]);
  jobs = mz_host::enc_header_job;
  blocks = mz_host::enc_header_cb;
  cycles = mz_host::enc_header_cycle;
endfunction

// Job id {queue, slot} is not visible from outside, so a header is matched to a job by queue and
// by the order of the queue's encode jobs
function automatic int header_queue(int job_id);
  return job_id >> 3;
endfunction

// Port log of AW and AR handshakes, started once per test
task automatic dl_start();
  dl_blocks_at_start = enc_blocks_checked();
  dl_start_cycle = cycle;
  if (dl_aw_watching) return;
  dl_aw_watching = 1;
  fork
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1 && axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        dl_aw_addr.push_back(axi.awaddr);
        dl_aw_cycle.push_back(cycle);
        dl_aw_id.push_back(int'(axi.awid));
      end
      if (rst_n === 1'b1 && axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
        dl_b_id.push_back(int'(axi.bid));
        dl_b_cycle.push_back(cycle);
      end
      if (rst_n === 1'b1 && axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        dl_ar_addr.push_back(axi.araddr);
        dl_ar_cycle.push_back(cycle);
        dl_ar_beats.push_back(int'(axi.arlen) + 1);
      end
    end
  join_none
endtask

function automatic bit in_output(mz_job job, longint unsigned addr);
  return addr >= job.out_addr() && addr < job.out_addr() + (job.g() + 7) / 8;
endfunction

// Cycles of the first and last AW into the job's output, 0 when none
function automatic void output_span(mz_job job, output longint unsigned first,
                                    output longint unsigned last, output int bursts);
  first = 0;
  last = 0;
  bursts = 0;
  foreach (dl_aw_addr[i]) begin
    if (!in_output(job, dl_aw_addr[i])) continue;
    if (bursts == 0) first = dl_aw_cycle[i];
    last = dl_aw_cycle[i];
    bursts++;
  end
endfunction

// Cycle of the write response of AW number i of the log, 0 while it is outstanding. The memory
// model answers the bursts of one ID in order.
function automatic longint unsigned response_cycle(int i);
  int earlier = 0;
  for (int k = 0; k < i; k++) if (dl_aw_id[k] == dl_aw_id[i]) earlier++;
  foreach (dl_b_id[k]) begin
    if (dl_b_id[k] != dl_aw_id[i]) continue;
    if (earlier == 0) return dl_b_cycle[k];
    earlier--;
  end
  return 0;
endfunction

// First bit of block r in the output of an encode job, and first byte of its payload in the input
function automatic longint unsigned block_first_bit(mz_job job, int r);
  longint unsigned first = 0;
  int ea_count = int'(job.field(MZ_D_EA_COUNT, 8));
  for (int i = 0; i < r; i++)
  first += i < ea_count ? job.field(MZ_D_EA, 16) : job.field(MZ_D_EB, 16);
  return first;
endfunction

function automatic longint unsigned block_first_byte(mz_job job, int r);
  return r * (job.field(MZ_D_KP, 16) - (job.cbs() > 1 ? 24 : 0)) / 8;
endfunction

// Blocks of an encode job whose input read was issued by cycle, counted by the beat that holds the
// last payload byte of each block. No earlier block reads that beat, since every block of these
// tests has more than 64 payload bytes.
function automatic int blocks_read(mz_job job, longint unsigned by_cycle);
  int blocks = 0;
  for (int r = 0; r < job.cbs(); r++) begin
    longint unsigned end_byte = block_first_byte(job, r + 1);
    longint unsigned last;
    bit seen = 0;
    if (end_byte > job.tbs() / 8) end_byte = job.tbs() / 8;
    last = job.in_addr() + end_byte - 1;
    foreach (dl_ar_addr[i])
    if (dl_ar_cycle[i] <= by_cycle && dl_ar_addr[i] <= last &&
        last < dl_ar_addr[i] + 64 * dl_ar_beats[i])
      seen = 1;
    if (seen) blocks = r + 1;
  end
  return blocks;
endfunction

function automatic int output_bursts(mz_job job);
  longint unsigned first;
  longint unsigned last;
  int bursts;
  output_span(job, first, last, bursts);
  return bursts;
endfunction

task automatic wait_output_started(mz_job job, int limit = 200000);
  int waited = 0;
  while (output_bursts(job) == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(output_bursts(job) != 0, $sformatf("%s wrote no output after %0d cycles", job.describe(),
                                           limit));
endtask

// Every code block of every encode job completed with the model's record since dl_start passed
// the monitor
task automatic dl_finish();
  int expected = 0;
  int unsigned checked = enc_blocks_checked() - dl_blocks_at_start;
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    if (job.op() == 1 && job.done && job.done_cycle >= dl_start_cycle && job.exp_desc_err == 0 &&
        job.outcome == OUTCOME_MODEL &&
        job.seen_cpl[MZ_C_STATUS+:8] != MZ_ST_ABORTED)
      expected += int'(job.exp_cpl[MZ_C_CB_PASSED+:8]);
  end
  $display("ENCODE: %0d code words with zero syndrome checked by the monitor, %0d code blocks in completed jobs",
           checked, expected);
  check(checked > 0, "the encoder monitor checked no code word");
  check(checked >= expected, $sformatf("the encoder monitor checked %0d code words, %0d expected",
                                       checked, expected));
endtask

// TESTS

// Both base graphs, Zc = 2 with filler, Zc = 384, CRC16 with C = 1, CRC24A with C > 1 (the TB CRC
// in the last block), unequal EA and EB, and E above Ncb
task automatic test_enc_graphs();
  dl_start();
  setup_queue(0);
  setup_queue(3);
  run_encode(encode_job("bg1 zc2 f4", 1, 24, 2, 120, 0), 0);
  run_encode(encode_job("bg1 zc2 f20", 1, 8, 1, 100, 2), 3);
  run_encode(encode_job("bg1 zc384 crc24a c1", 1, 8424, 8, 20000, 1), 0);
  run_encode(encode_job("bg2 zc384 crc16 c1", 2, 3824, 6, 9000, 0), 3);
  run_encode(encode_job("bg1 crc16 c1", 1, 3824, 4, 8000, 3), 0);
  run_encode(encode_job("bg1 crc24a c3", 1, 20016, 4, 24004, 0), 3);
  run_encode(encode_job("bg2 crc24a c2", 2, 5000, 2, 13002, 2), 0);
  run_encode(encode_job("bg2 e above ncb", 2, 288, 2, 4400, 3), 3);
  wait_all();
  dl_finish();
endtask

// Every Qm with every rv, and limited-buffer Ncb with rv 3 wrapping past Ncb
task automatic test_enc_qm_rv();
  int qms[5] = '{1, 2, 4, 6, 8};
  dl_start();
  setup_queue(1);
  setup_queue(2);
  foreach (qms[i])
  for (int rv = 0; rv < 4; rv++)
  run_encode(encode_job($sformatf("qm%0d rv%0d", qms[i], rv), 2, 504, qms[i], 1200 + 24 * rv, rv),
             1 + rv % 2);
  run_encode(encode_job("bg1 lbrm rv3", 1, 8424, 2, 16000, 3, 12000), 1);
  run_encode(encode_job("bg2 lbrm rv3", 2, 5000, 2, 12000, 3, 5000), 2);
  run_encode(encode_job("bg1 lbrm k-2zc rv3", 1, 8424, 4, 12000, 3, 8448 - 768), 1);
  run_encode(encode_job("bg1 lbrm e above ncb", 1, 1000, 6, 9000, 3, 1200), 2);
  wait_all();
  dl_finish();
endtask

// A queue-0 encode job posted while a long queue-1 encode job runs starts at the next code-block
// boundary, and a queue-0 decode job posted with it completes while the encode job still runs
task automatic test_enc_preempt();
  mz_job long_job;
  mz_job urgent;
  mz_job decode;
  int jobs[$];
  int blocks[$];
  longint unsigned cycles[$];
  longint unsigned starts[$];
  longint unsigned long_first;
  longint unsigned long_last;
  longint unsigned urgent_first;
  longint unsigned urgent_last;
  longint unsigned decode_aw;
  longint unsigned event_cycle;
  int long_bursts;
  int urgent_bursts;
  int first_urgent;
  int last_urgent;
  int long_before;
  int long_after;
  int started_after;

  dl_start();
  setup_queue(0);
  setup_queue(1);
  long_job = encode_job("long q1", 1, 67368, 2, 8 * 20000, 0);
  run_encode(long_job, 1);
  wait_output_started(long_job);
  urgent = encode_job("urgent q0", 2, 3824, 4, 8000, 1);
  run_encode(urgent, 0);
  decode = load("top_small", 0);
  place(decode, 0);
  run_job(decode);
  wait_all();

  // Order at the AW port
  output_span(long_job, long_first, long_last, long_bursts);
  output_span(urgent, urgent_first, urgent_last, urgent_bursts);
  decode_aw = 0;
  foreach (dl_aw_addr[i])
  if (dl_aw_addr[i] >= decode.out_addr() && dl_aw_addr[i] < decode.out_addr() + decode.tbs() / 8)
    decode_aw = dl_aw_cycle[i];
  $display("PREEMPT ENC: long job output AW from cycle %0d to %0d, queue-0 encode job from %0d to %0d, queue-0 decode output at %0d",
           long_first, long_last, urgent_first, urgent_last, decode_aw);
  check(long_first < urgent_first && urgent_last < long_last,
        "the queue-0 encode job's output was not written inside the long job's");
  check(long_first < decode_aw && decode_aw < long_last,
        "the queue-0 decode job's output was not written while the long encode job ran");
  check(decode.done_cycle < long_job.done_cycle, "the queue-0 decode job did not complete first");
  check(urgent.done_cycle < long_job.done_cycle, "the queue-0 encode job did not complete first");

  // Order of the code-block headers, and the long job's blocks begun after the encoder had the
  // queue-0 job
  enc_headers(jobs, blocks, cycles);
  starts = mz_host::enc_header_start;
  event_cycle = mz_host::enc_job_event.exists(urgent.out_addr()) ?
      mz_host::enc_job_event[urgent.out_addr()] : 0;
  first_urgent = -1;
  last_urgent = -1;
  foreach (jobs[i]) begin
    if (header_queue(jobs[i]) != 0) continue;
    if (first_urgent < 0) first_urgent = i;
    last_urgent = i;
  end
  long_before = 0;
  long_after = 0;
  started_after = 0;
  foreach (jobs[i]) begin
    if (header_queue(jobs[i]) != 1) continue;
    if (first_urgent >= 0 && i < first_urgent) begin
      long_before++;
      if (starts[i] > event_cycle) started_after++;
    end
    if (last_urgent >= 0 && i > last_urgent) long_after++;
    $display("PREEMPT ENC: queue-1 block %0d first column at %0d, header at %0d", blocks[i],
             starts[i], cycles[i]);
  end
  foreach (dl_ar_addr[i]) begin
    if (dl_ar_addr[i] >= long_job.in_addr() && dl_ar_addr[i] < long_job.in_addr() + long_job.tb_in.size())
      $display("PREEMPT ENC: queue-1 input read at %0d, beat %0d", dl_ar_cycle[i],
               (dl_ar_addr[i] - long_job.in_addr()) / 64);
    if (dl_ar_addr[i] >= urgent.in_addr() && dl_ar_addr[i] < urgent.in_addr() + urgent.tb_in.size())
      $display("PREEMPT ENC: queue-0 input read at %0d, beat %0d", dl_ar_cycle[i],
               (dl_ar_addr[i] - urgent.in_addr()) / 64);
  end
  if (first_urgent >= 0)
    $display("PREEMPT ENC: queue-0 job event at %0d, its first column at %0d, header at %0d",
             event_cycle, starts[first_urgent], cycles[first_urgent]);
  $display("PREEMPT ENC: %0d long-job blocks before the queue-0 job, %0d after it, %0d begun after the queue-0 job event",
           long_before, long_after, started_after);
  check(event_cycle != 0, "no job event seen for the queue-0 encode job");
  check(first_urgent >= 0 && last_urgent - first_urgent + 1 == urgent.cbs(), $sformatf(
        "queue-0 encode headers from %0d to %0d, expected %0d together", first_urgent,
        last_urgent, urgent.cbs()));
  check(long_before > 0 && long_after > 0, "the long job's blocks do not surround the queue-0 job");
  // The block whose columns follow the job event may already be loaded and encoded, so one such
  // block is allowed before the queue-0 block
  check(started_after <= 1, $sformatf(
        "%0d long-job blocks begun after the queue-0 job event, at most one may be", started_after));
  dl_finish();
endtask

// Records of one queue in descriptor order across encode and decode jobs, with a short decode job
// behind a long encode job whose record it must wait for
task automatic test_enc_order();
  mz_job long_job;
  mz_job short_decode;
  mz_job jobs[$];
  longint unsigned status_written;
  dl_start();
  setup_queue(2);
  setup_queue(5);
  long_job = encode_job("long q2", 1, 33672, 2, 4 * 12000, 1);
  run_encode(long_job, 2);
  short_decode = load("top_small", 0);
  place(short_decode, 2);
  run_job(short_decode);
  run_encode(encode_job("short q2", 2, 288, 2, 600, 0), 2);
  jobs.push_back(load("top_c2_bg2", 0));
  jobs.push_back(load("top_qm4", 0));
  foreach (jobs[n]) begin
    place(jobs[n], n == 0 ? 2 : 5);
    run_job(jobs[n]);
  end
  run_encode(encode_job("q5 a", 1, 3824, 2, 7000, 2), 5);
  run_encode(encode_job("q5 b", 2, 1512, 4, 2400, 0), 5);
  run_encode(encode_job("q2 tail", 1, 8, 2, 60, 3), 2);
  wait_all();
  status_written = ddr.granule_written[short_decode.cbs_addr() >> 4];
  $display("ORDER: short decode's CB status written at %0d, long encode record at %0d, decode record at %0d",
           status_written, long_job.done_cycle, short_decode.done_cycle);
  check(short_decode.done_cycle > long_job.done_cycle, "decode record ahead of the encode record");
  dl_finish();
endtask

// Abort of queue 1 with a running encode job and one not started, then a queue-0 job, then queue 1
// restarts. The abort comes just after the running job has read the input of a further block, which
// therefore waits behind the block in the encoder. That block and the ones after it are dropped: at
// the ports none of their bytes is written, and the record has status 3 and follows the responses
// of the output writes. The queue-0 job is posted only after that record, because its arrival
// would drop the waiting block as well.
task automatic test_enc_abort();
  mz_job running;
  mz_job waiting;
  mz_job other;
  mz_job job;
  bit [31:0] data;
  int reads_before;
  int waited;
  int issued;
  int output_begun;
  longint unsigned abort_cycle;
  longint unsigned out_first;
  longint unsigned out_granules;
  longint unsigned prefix;
  int holes;
  int last_out;
  int record_aw;
  longint unsigned cq_first;
  longint unsigned cq_end;
  bit responses_missing;
  dl_start();
  setup_queue(0);
  setup_queue(1);
  running = encode_job("running q1", 1, 50520, 2, 6 * 9000, 0);
  running.outcome = OUTCOME_ABORT;
  run_encode(running, 1);
  waiting = encode_job("waiting q1", 2, 5000, 2, 13000, 0);
  waiting.outcome = OUTCOME_ABORT;
  run_encode(waiting, 1);
  other = encode_job("q0 during abort", 2, 1512, 4, 2400, 2);
  wait_output_started(running);
  reads_before = blocks_read(running, cycle);
  waited = 0;
  while (blocks_read(running, cycle) == reads_before && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  abort_cycle = cycle;
  issued = blocks_read(running, abort_cycle);
  set_queue_enable(1, 1, 1);
  wait_done(running);
  run_encode(other, 0);
  wait_done(waiting);
  wait_done(other);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);

  // Blocks whose output had begun at the abort, by the last bit of the first beat of each burst
  output_begun = 0;
  foreach (dl_aw_addr[i]) begin
    longint unsigned last_bit;
    if (dl_aw_cycle[i] > abort_cycle || !in_output(running, dl_aw_addr[i])) continue;
    last_bit = 8 * (dl_aw_addr[i] - running.out_addr()) + 511;
    for (int r = 0; r < running.cbs(); r++)
    if (block_first_bit(running, r) <= last_bit && r + 1 > output_begun) output_begun = r + 1;
  end

  // Written output in 16-byte granules: a prefix, and nothing after it
  out_first = running.out_addr() >> 4;
  out_granules = (running.g() + 127) / 128;
  prefix = 0;
  while (prefix < out_granules && ddr.granule_written.exists(out_first + prefix)) prefix++;
  holes = 0;
  for (longint unsigned g = prefix; g < out_granules; g++)
  if (ddr.granule_written.exists(out_first + g)) holes++;
  $display("ABORT ENC: abort at cycle %0d, %0d cycles after the output began; input of %0d of %0d blocks read, output of %0d begun",
           abort_cycle, waited, issued, running.cbs(), output_begun);
  $display("ABORT ENC: %0d of %0d output granules written, up to bit %0d; block %0d starts at bit %0d",
           prefix, out_granules, 128 * prefix, issued - 1, block_first_bit(running, issued - 1));
  check(waited < 20000, "the running job read no further input after its output began");
  check(output_begun >= 1 && issued >= output_begun + 2, $sformatf(
        "at the abort the input of %0d blocks was read and the output of %0d had begun, so no second block waited",
        issued, output_begun));
  check(holes == 0, $sformatf("%0d output granules written after the first one left out", holes));
  check(128 * prefix <= block_first_bit(running, issued - 1), $sformatf(
        "bytes of block %0d written, which was only queued when the abort came", issued - 1));
  check(128 * prefix + 512 >= block_first_bit(running, output_begun), $sformatf(
        "output stops at bit %0d, before the end of block %0d, whose writes had begun",
        128 * prefix, output_begun - 1));

  // The record follows the responses of the output writes
  last_out = -1;
  responses_missing = 0;
  foreach (dl_aw_addr[i]) begin
    if (!in_output(running, dl_aw_addr[i])) continue;
    last_out = i;
    if (response_cycle(i) == 0) responses_missing = 1;
  end
  cq_first = host.cq_base[1];
  cq_end = cq_first + 64 * host.cq_size[1];
  record_aw = -1;
  foreach (dl_aw_addr[i])
  if (record_aw < 0 && dl_aw_cycle[i] >= dl_start_cycle && dl_aw_addr[i] >= cq_first &&
      dl_aw_addr[i] < cq_end)
    record_aw = i;
  check(!responses_missing, "an output write of the aborted job has no response");
  check(last_out >= 0 && record_aw >= 0, "no output write or no record of the aborted job seen");
  if (last_out >= 0 && record_aw >= 0) begin
    $display("ABORT ENC: last output write at %0d, response at %0d; record written at %0d, response at %0d, seen by the host at %0d",
             dl_aw_cycle[last_out], response_cycle(last_out), dl_aw_cycle[record_aw],
             response_cycle(record_aw), running.done_cycle);
    check(dl_aw_cycle[record_aw] > dl_aw_cycle[last_out], "record written before the output");
    check(response_cycle(record_aw) > response_cycle(last_out),
          "record answered before the output writes");
    check(running.done_cycle > response_cycle(record_aw), "record seen before its response");
  end
  check(running.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED, "the running job's status is not 3");
  check(output_bursts(waiting) == 0, "the job not started wrote output");
  restart_queue(1);
  job = encode_job("after restart", 1, 3824, 2, 8000, 0);
  run_encode(job, 1);
  wait_done(job);
  dl_finish();
endtask

// SLVERR on encoder input reads or on an output write, then a clean job
task automatic enc_slverr(string kind);
  mz_job job;
  mz_job after;
  bit [31:0] data;
  dl_start();
  setup_queue(4);
  job = encode_job({"slverr ", kind}, 2, 5000, 2, 13000, 0);
  place_encode(job, 4);
  if (kind == "in") begin
    ddr.inject(job.in_addr() + 128, 64, 0, -1, kind);
    job.in_rd_err = 1;
  end else begin
    ddr.inject(job.out_addr() + 64, 64, 1, -1, kind);
    job.data_wr_err = 1;
  end
  host.submit(job);
  wait_done(job);
  check(ddr.injection_hits(kind) > 0, $sformatf("injected %s error never hit", kind));
  host.read32(MZ_R_ERR, data);
  if (kind == "in") check(data[11] && !data[10], $sformatf("ERR %h after an input read error", data));
  else check(data[10] && !data[11], $sformatf("ERR %h after an output write error", data));
  host.read32(MZ_R_CNT_AXI_ERR, data);
  if (kind == "in")
    check(data >= ddr.rd_error_bursts && data > 0, $sformatf(
          "CNT_AXI_ERR %0d after %0d failed read bursts", data, ddr.rd_error_bursts));
  else
    check(data == ddr.wr_error_bursts, $sformatf("CNT_AXI_ERR %0d after %0d failed write bursts",
                                                 data, ddr.wr_error_bursts));
  host.write32(MZ_R_ERR, 32'hC00);
  expect_reg(MZ_R_ERR, 32'hC00, 0, "ERR bits after a write of ones");
  after = encode_job("after", 1, 3824, 4, 8000, 0);
  run_encode(after, 4);
  wait_done(after);
  dl_finish();
endtask

// STOP while an encode job runs and another is fetched: both run to completion, IDLE follows,
// then reset and a new job
task automatic test_enc_stop_idle();
  mz_job running;
  mz_job fetched;
  mz_job job;
  bit [31:0] data;
  dl_start();
  setup_queue(1);
  setup_queue(2);
  running = encode_job("running", 1, 33672, 2, 4 * 12000, 2);
  run_encode(running, 1);
  fetched = encode_job("fetched", 2, 5000, 2, 13000, 1);
  run_encode(fetched, 2);
  poll(host.qreg(2, MZ_RQ_STATUS), 32'h4, 32'h4, 5000, data);
  wait_output_started(running);
  host.write32(MZ_R_CTRL, 1 << MZ_CTRL_STOP);
  poll(MZ_R_STATUS, 32'h4, 32'h4, 5000, data);
  check(!running.done, "the encode job completed before STOP closed the ingress");
  wait_done(running);
  wait_done(fetched);
  poll(MZ_R_STATUS, 32'h1, 32'h1, 20000, data);
  check(ddr.outstanding() == 0, $sformatf("IDLE with %0d bursts outstanding", ddr.outstanding()));
  dl_finish();

  apply_reset(5);
  queues_used.delete();
  check_after_reset();
  setup_queue(0);
  job = encode_job("after reset", 2, 1512, 6, 2400, 3);
  dl_start();
  run_encode(job, 0);
  wait_done(job);
  dl_finish();
endtask

// Reset in mid-encode with the models, then encode and decode jobs from a clean start
task automatic test_enc_reset_mid();
  mz_job running;
  mz_job job;
  dl_start();
  setup_queue(0);
  setup_queue(1);
  running = encode_job("running", 1, 50520, 2, 6 * 9000, 0);
  run_encode(running, 1);
  job = load("top_c2_bg2", 0);
  place(job, 0);
  run_job(job);
  wait_output_started(running);
  wait_cycles(200);
  check(!running.done && ddr.outstanding() != 0, "no encode traffic in flight at the reset");

  @(posedge clk);
  rst_n <= 1'b0;
  host.reset();
  wait_cycles(5);
  forget_jobs();
  queues_used.delete();
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);

  check_after_reset();
  setup_queue(0);
  setup_queue(1);
  dl_start();
  run_encode(encode_job("after reset q1", 1, 20016, 4, 24004, 1), 1);
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  run_encode(encode_job("after reset q0", 2, 288, 2, 4400, 3), 0);
  wait_all();
  dl_finish();
endtask

// A few encode jobs and one decode job, for the builds of other sizes
task automatic test_enc_small();
  mz_job job;
  dl_start();
  setup_queue(0);
  setup_queue(1);
  run_encode(encode_job("bg1 zc384 c2", 1, 16824, 4, 20000, 2), 1);
  run_encode(encode_job("bg1 zc2", 1, 24, 2, 120, 1), 0);
  run_encode(encode_job("bg2 qm6", 2, 504, 6, 1200, 3, 2000), 1);
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  wait_all();
  dl_finish();
endtask

// Random encode and decode jobs over four queues
task automatic test_enc_random_mix();
  string names[$] = '{"top_small", "top_c2_bg2", "top_qm1", "top_qm6", "top_zc2_bg1", "top_crc16",
                      "top_lbrm_odd"};
  int qms[5] = '{1, 2, 4, 6, 8};
  int rounds = 10;
  void'($value$plusargs("ROUNDS=%d", rounds));
  dl_start();
  for (int q = 0; q < 4; q++) setup_queue(q, 8, 4);
  for (int n = 0; n < rounds; n++) begin
    int q = $urandom_range(3, 0);
    if ($urandom_range(1, 0)) begin
      mz_job job = load(names[$urandom_range(names.size() - 1, 0)], 0);
      place(job, q);
      run_job(job);
    end else begin
      int bg = $urandom_range(2, 1);
      int tbs;
      int qm = qms[$urandom_range(4, 0)];
      int c;
      int zc;
      int n_bits;
      int ncb;
      int g;
      do tbs = 8 * $urandom_range(bg == 1 ? 3000 : 600, 1); while (mz_dpi_segment(tbs, bg - 1, 0) < 0);
      c = mz_dpi_segment(tbs, bg - 1, 0);
      zc = mz_dpi_segment(tbs, bg - 1, 3);
      n_bits = (bg == 1 ? 66 : 50) * zc;
      ncb = $urandom_range(1, 0) ? n_bits : $urandom_range(n_bits, mz_dpi_segment(tbs, bg - 1, 2) - 2 * zc);
      g = qm * $urandom_range(c * (ncb + ncb / 2 < 32768 ? ncb + ncb / 2 : 32768) / qm, c);
      run_encode(cbg_draw(encode_job($sformatf("random %0d", n), bg, tbs, qm, g, $urandom_range(3, 0), ncb)), q);
    end
    if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(3000, 0));
  end
  wait_all();
  dl_finish();
endtask

// LLRs of the block's own output, through a noiseless or an AWGN channel, as the decode job of the
// same transport block
function automatic mz_job decode_of(mz_job enc, int qm, int snr_centi_db, string name);
  mz_job job = new();
  int offset = 0;
  int c = enc.cbs();
  int ea_count = int'(enc.field(MZ_D_EA_COUNT, 8));
  int ea = int'(enc.field(MZ_D_EA, 16));
  int eb = int'(enc.field(MZ_D_EB, 16));
  job.name = name;
  job.index = ++job_counter;
  job.desc = enc.desc;
  job.set_field(MZ_D_OP, 2, 0);
  job.set_field(MZ_D_NEW_DATA, 1, 1);
  job.set_field(MZ_D_HARQ_EN, 1, 0);
  job.set_field(MZ_D_TERM_EN, 1, 1);
  job.set_field(MZ_D_ED_EN, 1, 0);
  job.set_field(MZ_D_MAX_ITER, 8, 12);
  job.set_field(MZ_D_ED_LIMIT, 8, 0);
  job.set_field(MZ_D_OFFSET, 3, 1);
  job.set_field(MZ_D_T0, 10, 0);
  job.set_field(MZ_D_TD, 8, 0);
  job.set_field(MZ_D_COVER_COLS, 7, enc.exp_cover_cols);
  void'(mz_dpi_chan_reset());
  for (int j = 0; j < enc.g(); j++) begin
    byte value = ddr.read_byte(enc.out_addr() + j / 8);
    void'(mz_dpi_chan_push((value >> (j % 8)) & 1));
  end
  if (mz_dpi_chan_run(qm, snr_centi_db, 24, $urandom()) != 0) $fatal(1, "channel refused %s", name);
  for (int r = 0; r < c; r++) begin
    int e = r < ea_count ? ea : eb;
    job.add_packet(e);
    for (int i = 0; i < e; i++) job.llr.push_back(8'(mz_dpi_chan_llr(offset + i)));
    offset += e;
  end
  for (int i = 0; i < enc.tbs() / 8; i++) job.sent_tb.push_back(enc.tb_in[i]);
  return job;
endfunction

// Encode by the block, channel, decode by the block: the transport block comes back
task automatic test_enc_loop();
  mz_job enc[3];
  mz_job decs[$];
  int qms[3] = '{2, 1, 2};
  int snrs[3] = '{800, 400, 600};
  dl_start();
  setup_queue(0);
  setup_queue(1);
  enc[0] = encode_job("loop bg2 c2 qpsk", 2, 5000, 2, 13000, 0);
  enc[1] = encode_job("loop bg1 bpsk", 1, 1000, 1, 3000, 1);
  enc[2] = encode_job("loop bg1 c2 lbrm", 1, 8440, 2, 2 * 9000, 0, 10000);
  foreach (enc[i]) run_encode(enc[i], 1);
  foreach (enc[i]) wait_done(enc[i]);

  // Every decode job is posted at once
  foreach (enc[i]) begin
    for (int noisy = 0; noisy < 2; noisy++) begin
      mz_job dec = decode_of(enc[i], qms[i], noisy ? snrs[i] : -1, $sformatf(
                             "%s %s", enc[i].name, noisy ? "awgn" : "noiseless"));
      place(dec, 0);
      run_job(dec);
      check(dec.exp_status == MZ_ST_OK && dec.exp_tb == dec.sent_tb, $sformatf(
            "%s: the model does not decode the block's output (status %0d)", dec.name,
            dec.exp_status));
      decs.push_back(dec);
    end
  end
  wait_all();
  foreach (decs[d]) begin
    check(decs[d].done, $sformatf("%s: no record", decs[d].name));
    for (int b = 0; b < decs[d].sent_tb.size(); b++) begin
      if (ddr.read_byte(decs[d].out_addr() + b) !== decs[d].sent_tb[b]) begin
        fail($sformatf("%s: decoded byte %0d differs from the transport block encoded",
                       decs[d].name, b));
        break;
      end
    end
  end
  dl_finish();
endtask

// Encode descriptors in the descriptor-check test: accepted with the decode-only fields out of
// range, refused by a shared check without a drain entry or any access to their buffers
task automatic desc_encode_jobs();
  mz_job job;
  string what[4] = '{"OP 1", "OP 1, MAX_ITER 0", "OP 1, ZC 41", "OP 1, IN_ADDR + 32"};
  int codes[4] = '{0, 0, 2, 8};
  dl_start();
  for (int n = 0; n < 4; n++) begin
    job = encode_job(what[n], 2, 1512, 4, 2400, n % 4);
    place_encode(job, 0);
    case (n)
      1: job.set_field(MZ_D_MAX_ITER, 8, 0);
      2: job.set_field(MZ_D_ZC, 9, 41);
      3: job.set_field(MZ_D_IN_ADDR, 64, job.in_addr() + 32);
      default: ;
    endcase
    host.submit(job);
    check(job.exp_desc_err == codes[n], $sformatf(
          "%s: the model gives code %0d, the specification %0d", job.describe(), job.exp_desc_err,
          codes[n]));
    wait_done(job);
    if (!job.done) continue;
    check(job.seen_cpl[MZ_C_DESC_ERR+:8] == codes[n], $sformatf(
          "%s: DESC_ERR %0d, expected %0d", job.describe(), job.seen_cpl[MZ_C_DESC_ERR+:8],
          codes[n]));
    if (codes[n] == 0) continue;
    check(output_bursts(job) == 0, $sformatf("%s: refused, yet its output was written",
                                              job.describe()));
    wait_cycles(20);
    expect_reg(MZ_R_DRAIN, 32'hFF, 0, {job.name, ": drain entry left by an encode job"});
  end
  dl_finish();
endtask

// Back-to-back one-block encode jobs, three on queue 3 and then three on queue 0. Each job starts
// while the loader still holds the block of the one before, so the input read of every job after
// the first is issued before the header of the job before it, and the encoder checker sees blocks
// of two jobs of one slot in the loader at once. The monitor checks every output byte.
task automatic test_enc_back_to_back();
  int queues[2] = '{3, 0};
  bit overlap_seen[2];
  bit watching;
  mz_job jobs[2][$];
  int hdr_jobs[$];
  int hdr_blocks[$];
  longint unsigned hdr_cycles[$];

  dl_start();
  setup_queue(0);
  setup_queue(3);
  overlap_seen = '{0, 0};
  watching = 1;
`ifndef MZ_LOOPBACK
`ifndef MZ_GLS
  fork
    while (watching) begin
      @(posedge clk);
      if (u_dut.u_enc.u_enc_checker.overlap[0] === 1'b1) overlap_seen[0] = 1;
      if (u_dut.u_enc.u_enc_checker.overlap[1] === 1'b1) overlap_seen[1] = 1;
    end
  join_none
`endif
`endif
  foreach (queues[n]) begin
    for (int i = 0; i < 3; i++) begin
      mz_job job = encode_job($sformatf("q%0d one block %0d", queues[n], i), 2, 1000 + 64 * i,
                              2 * (i + 1), 1800 + 96 * i, i);
      place_encode(job, queues[n]);
      host.submit(job, 0);
      jobs[n].push_back(job);
    end
    host.doorbell(queues[n]);
    wait_all();
  end
  watching = 0;

  // The input reads of each job against the header of the job before it
  enc_headers(hdr_jobs, hdr_blocks, hdr_cycles);
  foreach (queues[n]) begin
    longint unsigned headers[$];
    foreach (hdr_jobs[h]) if (header_queue(hdr_jobs[h]) == queues[n]) headers.push_back(hdr_cycles[h]);
    check(headers.size() == 3, $sformatf("%0d headers of queue %0d, expected 3", headers.size(),
                                         queues[n]));
    for (int i = 1; i < 3 && i < headers.size(); i++) begin
      longint unsigned read_at = 0;
      foreach (dl_ar_addr[a])
      if (read_at == 0 && dl_ar_addr[a] >= jobs[n][i].in_addr() &&
          dl_ar_addr[a] < jobs[n][i].in_addr() + jobs[n][i].tb_in.size())
        read_at = dl_ar_cycle[a];
      $display("BACK TO BACK: queue %0d job %0d input read at %0d, header of job %0d at %0d",
               queues[n], i, read_at, i - 1, headers[i-1]);
      check(read_at != 0 && read_at < headers[i-1], $sformatf(
            "queue %0d job %0d read its input at %0d, not before the header of the job before it at %0d",
            queues[n], i, read_at, headers[i-1]));
    end
  end
`ifndef MZ_LOOPBACK
`ifndef MZ_GLS
  $display("BACK TO BACK: blocks of two jobs in the loader at once, queues 1 to 7 %0d, queue 0 %0d",
           overlap_seen[0], overlap_seen[1]);
  check(overlap_seen[0], "the loader never held blocks of two queue 1 to 7 jobs at once");
  check(overlap_seen[1], "the loader never held blocks of two queue-0 jobs at once");
`endif
`endif
  dl_finish();
endtask

task automatic run_test_dl(string name, output bit found);
  found = 1;
  case (name)
    "enc_graphs": test_enc_graphs();
    "enc_qm_rv": test_enc_qm_rv();
    "enc_preempt": test_enc_preempt();
    "enc_order": test_enc_order();
    "enc_abort": test_enc_abort();
    "enc_slverr_in": enc_slverr("in");
    "enc_slverr_out": enc_slverr("out");
    "enc_stop_idle": test_enc_stop_idle();
    "enc_reset_mid": test_enc_reset_mid();
    "enc_small": test_enc_small();
    "enc_random_mix": test_enc_random_mix();
    "enc_loop": test_enc_loop();
    "enc_back_to_back": test_enc_back_to_back();
    default: found = 0;
  endcase
endtask
