// Top-level tests of the submission ring, aborted refused jobs, record retargeting and CRC spread

`ifndef MZ_LOOPBACK

localparam int RECORD_OUT_BIT = 3;  // Q_STATUS

// SUBMISSION SLOTS BEHIND SQ_HEAD
// An encode job of BG2, Zc 4 and one block of 40 bits, with 64 output bits
function automatic mz_job reuse_job(string name);
  mz_job job = cbg_small_job(name, 2, 4, 1, 5, 2, 0);
  job.set_field(MZ_D_EA_COUNT, 8, 1);
  job.set_field(MZ_D_EA, 16, 64);
  job.set_field(MZ_D_EB, 16, 64);
  return job;
endfunction

// Queue 3 has four submission slots. Three descriptors are posted while the memory holds ARREADY
// low, and SQ_HEAD must still read 0. The host posts two more as soon as SQ_HEAD shows room, the
// last of them in slot 0, and ARREADY rises 20 cycles after the two were handed to it. Every job
// must complete once and in order, which the host checks record by record against the model.
task automatic test_sq_head_reuse();
  localparam int Q = 3;
  mz_job jobs[5];
  bit [31:0] head;
  int reads_before;
  longint unsigned released;
  setup_queue(Q, 4, 8);
  foreach (jobs[i]) jobs[i] = reuse_job($sformatf("reuse%0d", i));

  // Three posted, none read
  ddr.hold_reads(0);
  wait_cycles(2);
  reads_before = ddr.rd_bursts;
  for (int i = 0; i < 3; i++) run_encode(jobs[i], Q, 0);
  host.doorbell(Q);
  wait_cycles(12);
  host.qread(Q, MZ_RQ_SQ_HEAD, head);
  check(ddr.rd_bursts == reads_before, "a read address was taken while ARREADY was held low");
  check(head == 0, $sformatf("SQ_HEAD reads %0d with no descriptor read", head));

  // Two more into the slots that SQ_HEAD has passed
  fork
    begin
      run_encode(jobs[3], Q);
      run_encode(jobs[4], Q);
    end
  join_none
  wait_cycles(20);
  ddr.release_reads();
  released = cycle;
  wait_jobs(null, 40000);
  check(jobs[4].sq_index == 0, $sformatf("the fifth job went to slot %0d, not slot 0", jobs[4].sq_index));
  for (int i = 1; i < 5; i++)
    check(jobs[i].done_cycle >= jobs[i-1].done_cycle, $sformatf("%s completed before %s",
                                                               jobs[i].describe(), jobs[i-1].describe()));
  $display("SQ HEAD REUSE: SQ_HEAD %0d with ARREADY low, reads released in cycle %0d, records in cycles %0d to %0d",
           head, released, jobs[0].done_cycle, jobs[4].done_cycle);
endtask

// ABORTED REFUSED JOB
// A decode job of queue 1 waits for its packets, a job with MAX_ITER 0 is refused behind it with
// code 11, and the queue is aborted. The refused job's record must have status 3 and keep code 11.
task automatic test_abort_desc_err();
  localparam int Q = 1;
  mz_job waiting;
  mz_job refused;
  bit [31:0] data;
  int index = -1;
  int waited = 0;
  setup_queue(Q);
  waiting = load("top_small", 0);
  place(waiting, Q);
  waiting.outcome = OUTCOME_ABORT;
  host.submit(waiting);
  refused = load("top_small", 0);
  place(refused, Q);
  refused.set_field(MZ_D_MAX_ITER, 8, 0);
  refused.outcome = OUTCOME_ABORT;
  host.submit(refused);
  check(refused.exp_desc_err == MZ_DE_ITER, $sformatf("%s: the model gives code %0d, the case needs 11",
                                                      refused.describe(), refused.exp_desc_err));

  // Refused and held behind the waiting job
  while (index < 0 && waited < 5000) begin
    wait_cycles(50);
    waited += 50;
    find_drain(refused.tag(), refused.cbs(), index);
  end
  check(index >= 0 && !waiting.done && !refused.done,
        "case not reached: the refused job left no drain entry, or a record came before the abort");
  set_queue_enable(Q, 1, 1);
  wait_done(waiting, 20000);
  wait_done(refused, 20000);
  check(refused.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED && refused.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_ITER,
        $sformatf("%s: status %0d and DESC_ERR %0d, expected 3 and 11", refused.describe(),
                  refused.seen_cpl[MZ_C_STATUS+:8], refused.seen_cpl[MZ_C_DESC_ERR+:8]));
  check(waiting.seen_cpl[MZ_C_DESC_ERR+:8] == 0, $sformatf("%s: DESC_ERR %0d", waiting.describe(),
                                                            waiting.seen_cpl[MZ_C_DESC_ERR+:8]));
  clear_drain_tag(waiting.tag());
  clear_drain_tag(refused.tag());
  poll(host.qreg(Q, MZ_RQ_STATUS), 1 << MZ_QSTATUS_ABORT_DONE, 1 << MZ_QSTATUS_ABORT_DONE, 20000, data);
  restart_queue(Q);
endtask

// RECORDS OF A HALTED QUEUE AT A NEW CQ_TAIL
string retarget_release;  // held record response to release at the first RECORD_OUT of 1
byte retarget_fill = 8'h5A;

// A record is out for certain while its burst waits in the memory model for its data or response
function automatic bit record_in_memory(int q);
  longint unsigned lo = host.cq_base[q];
  longint unsigned hi = lo + 64 * host.cq_size[q];
  foreach (ddr.wq[i]) if (ddr.wq[i].addr >= lo && ddr.wq[i].addr < hi) return 1;
  foreach (ddr.bq[id, i]) if (ddr.bq[id][i].addr >= lo && ddr.bq[id][i].addr < hi) return 1;
  return 0;
endfunction

task automatic take_records(int q, int tail);
  while (host.cq_head[q] != tail) begin
    host.check_record(q, corner_slot(q, host.cq_head[q]));
    host.cq_head[q] = (host.cq_head[q] + 1) % host.cq_size[q];
  end
endtask

// The procedure by which software places the later records of a disabled queue at slot target.
// Each pass reads CQ_TAIL, takes in the records before it, closes the ring behind the tail and
// waits for RECORD_OUT to fall; the procedure ends when CQ_TAIL has not moved.
task automatic retarget(int q, int target, output int passes, output int outs, output bit first_out);
  bit [31:0] tail;
  bit [31:0] status;
  bit [31:0] again;
  bit [1:0] response;
  longint unsigned taken;
  int reads;
  passes = 0;
  outs = 0;
  first_out = 0;
  forever begin
    passes++;
    if (passes > 8) begin
      fail($sformatf("queue %0d: the retarget procedure did not end in 8 passes", q));
      return;
    end
    host.qread(q, MZ_RQ_CQ_TAIL, tail);
    take_records(q, tail);
    host.qwrite(q, MZ_RQ_CQ_HEAD, (tail + 1) % host.cq_size[q]);

    // RECORD_OUT
    reads = 0;
    forever begin
      bit in_memory = record_in_memory(q);
      host.qread(q, MZ_RQ_STATUS, status);
      in_memory = in_memory && record_in_memory(q);
      reads++;
      if (passes == 1 && reads == 1) first_out = status[RECORD_OUT_BIT];
      if (in_memory && !status[RECORD_OUT_BIT])
        fail($sformatf("queue %0d: RECORD_OUT reads 0 while a record burst waits in the memory", q));
      if (!status[RECORD_OUT_BIT]) break;
      outs++;
      if (retarget_release != "") begin
        ddr.release_responses(retarget_release);
        retarget_release = "";
      end
      if (reads > 100) begin
        fail($sformatf("queue %0d: RECORD_OUT still 1 after %0d reads", q, reads));
        return;
      end
      wait_cycles(4);
    end
    if (status[MZ_QSTATUS_HALTED] && status[MZ_QSTATUS_ERR+:8] == 2) begin
      fail($sformatf("queue %0d: halted by a completion write error during the procedure", q));
      return;
    end

    // Moved: one more record to take in
    host.qread(q, MZ_RQ_CQ_TAIL, again);
    if (again != tail) begin
      check(again == (tail + 1) % host.cq_size[q], $sformatf(
            "queue %0d: CQ_TAIL moved from %0d to %0d with the ring closed behind it", q, tail, again));
      continue;
    end

    // Still: the new tail is taken
    write_with_response(host.qreg(q, MZ_RQ_CQ_TAIL), target, response, taken);
    check(response == 2'b00, $sformatf("queue %0d: CQ_TAIL write with no record out answered %0d", q,
                                       response));
    expect_reg(host.qreg(q, MZ_RQ_CQ_TAIL), '1, target, "CQ_TAIL after the procedure");
    host.cq_head[q] = target;
    host.qwrite(q, MZ_RQ_CQ_HEAD, target);
    return;
  end
endtask

// A decode job of queue q waiting for its packets, and a job behind it whose descriptor read is
// answered SLVERR, so that the queue halts with code 1
task automatic retarget_halt(int q, string injection, output mz_job waiting, output mz_job refused);
  bit [31:0] data;
  setup_queue(q, 8, 8);
  host.service_on[q] = 0;
  for (int i = 0; i < 64 * 8; i++) ddr.write_byte(host.cq_base[q] + i, retarget_fill);
  waiting = load("top_small", 0);
  place(waiting, q);
  host.submit(waiting);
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
  set_queue_enable(q, 0);
endtask

// Once every held record is in, past the failed entry and enabled with the host serving the ring.
// The interrupt of the halted queue is let fall first.
task automatic retarget_resume(int q);
  host.qwrite(q, MZ_RQ_SQ_HEAD, host.sq_tail[q]);
  set_queue_enable(q, 1);
  wait_cycles(32);
  host.halted[q] = 0;
  host.service_on[q] = 1;
endtask

// Case A: queue 3 is halted with no record out and its waiting job still to finish. RECORD_OUT
// must read 0 at once, the procedure must end in one pass, and both records must land from the new
// tail on. Case B: queue 2's waiting job gets its packets, its record lands at slot 0, and the
// fetch-error record is chosen for slot 1, whose response the memory holds until RECORD_OUT has
// been read as 1. The procedure must take in both records, end, and leave the ring at the new tail.
task automatic test_cq_retarget();
  localparam int TARGET = 5;
  mz_job waiting_a;
  mz_job refused_a;
  mz_job waiting_b;
  mz_job refused_b;
  mz_job after;
  bit [31:0] data;
  int passes;
  int outs;
  bit first_out;

  // Case A
  retarget_halt(3, "retarget A", waiting_a, refused_a);
  retarget(3, TARGET, passes, outs, first_out);
  $display("CQ RETARGET A: %0d passes, RECORD_OUT read 1 %0d times", passes, outs);
  check(passes == 1 && outs == 0 && !first_out, "case A: RECORD_OUT not 0 at once with no record out");
  source.send(waiting_a, 0, waiting_a.packet_len.size());
  poll(host.qreg(3, MZ_RQ_CQ_TAIL), '1, TARGET + 2, 40000, data);
  take_records(3, TARGET + 2);
  host.qwrite(3, MZ_RQ_CQ_HEAD, host.cq_head[3]);
  check(waiting_a.done && refused_a.done, "case A: records not both at the new tail");
  check(corner_changed(3, retarget_fill, TARGET, TARGET + 1) == 0, "case A: slots before the new tail written");
  expect_reg(host.qreg(3, MZ_RQ_STATUS), 1 << RECORD_OUT_BIT, 0, "case A: RECORD_OUT once every record landed");
  retarget_resume(3);

  // Case B
  retarget_halt(2, "retarget B", waiting_b, refused_b);
  ddr.hold_responses(host.cq_base[2] + 64, 64, "retarget slot 1");
  retarget_release = "retarget slot 1";
  source.send(waiting_b, 0, waiting_b.packet_len.size());
  poll(host.qreg(2, MZ_RQ_CQ_TAIL), '1, 1, 40000, data);
  retarget(2, TARGET, passes, outs, first_out);
  ddr.release_responses("retarget slot 1");
  retarget_release = "";
  $display("CQ RETARGET B: %0d passes, RECORD_OUT read 1 %0d times", passes, outs);
  check(outs > 0 && first_out, "case B: RECORD_OUT never read 1 while the record of slot 1 was held");
  check(passes == 2, $sformatf("case B: %0d passes, expected one for the held record and one to end", passes));
  check(waiting_b.done && refused_b.done, "case B: a record was not taken in by the procedure");
  retarget_resume(2);
  after = load("top_small", 0);
  place(after, 2);
  run_job(after);
  wait_done(after, 40000);
  check(corner_changed(2, retarget_fill, 0, 1) == 1, "case B: slots other than 0, 1 and the new tail written");
  expect_reg(host.qreg(2, MZ_RQ_CQ_TAIL), '1, TARGET + 1, "case B: CQ_TAIL after the next job");
  expect_reg(host.qreg(2, MZ_RQ_STATUS), 1 << RECORD_OUT_BIT, 0, "case B: RECORD_OUT once every record landed");
endtask

// TRANSPORT-BLOCK CRC OVER MORE THAN ONE BLOCK
// A job of BG1 and Zc 4: C blocks of PAYLOAD bits, E bits each, Qm 2. The LLRs are the encode
// model's bits for a random transport block at full strength, or random where the model refuses.
function automatic mz_job spread_job(string name, int op, int c, int payload, int tbs, int e);
  mz_job job = new();
  int kp = payload + (c > 1 ? 24 : 0);
  int status;
  logic [511:0] coded;
  job.name = name;
  job.index = ++job_counter;
  job.desc = '0;
  job.set_field(MZ_D_OP, 2, op);
  job.set_field(MZ_D_ZC, 9, 4);
  job.set_field(MZ_D_C, 8, c);
  job.set_field(MZ_D_KP, 16, kp);
  job.set_field(MZ_D_K, 16, 88);
  job.set_field(MZ_D_F, 16, 88 - kp);
  job.set_field(MZ_D_NCB, 16, 264);
  job.set_field(MZ_D_TBS, 24, tbs);
  job.set_field(MZ_D_EA_COUNT, 8, c);
  job.set_field(MZ_D_EA, 16, e);
  job.set_field(MZ_D_EB, 16, e);
  job.set_field(MZ_D_QM, 4, 2);
  job.set_field(MZ_D_MAX_ITER, 8, 8);
  job.set_field(MZ_D_TERM_EN, 1, 1);
  for (int i = 0; i < (tbs / 8 + 63) / 64 * 64; i++) job.tb_in.push_back(8'($urandom()));
  if (op == 1) return job;

  // Code bits
  coded = job.desc;
  coded[MZ_D_OP+:2] = 2'd1;
  void'(mz_dpi_enc_reset());
  for (int i = 0; i < 16; i++) void'(mz_dpi_enc_set_desc(i, coded[32*i+:32]));
  for (int i = 0; i < tbs / 8; i++) void'(mz_dpi_enc_set_tb(i, job.tb_in[i]));
  status = mz_dpi_enc_run();
  for (int i = 0; i < tbs / 8; i++) job.sent_tb.push_back(job.tb_in[i]);
  for (int r = 0; r < c; r++) begin
    job.add_packet(e);
    for (int i = 0; i < e; i++) begin
      int position = r * e + i;
      if (status != 0) job.llr.push_back(8'($urandom()));
      else job.llr.push_back(((mz_dpi_enc_out_byte(position / 8) >> (position % 8)) & 1) ? -8'sd100 : 8'sd100);
    end
  end
  return job;
endfunction

// Posts a decode job with all its packets. A refused job must write nothing, and its drain entry
// is cleared once its packets are dropped.
task automatic spread_case(mz_job job, int code, string what);
  job.name = {job.name, " (", what, ")"};
  place(job, 0);
  host.submit(job);
  check(job.exp_desc_err == code, $sformatf("%s: the model gives code %0d, the case needs %0d",
                                            job.describe(), job.exp_desc_err, code));
  source.send(job, 0, job.packet_len.size());
  wait_done(job, 40000);
  wait_source(job.name);
  if (!job.done) return;
  check(job.seen_cpl[MZ_C_DESC_ERR+:8] == code, $sformatf("%s: DESC_ERR %0d, expected %0d", job.describe(),
                                                          job.seen_cpl[MZ_C_DESC_ERR+:8], code));
  if (code != 0) begin
    check_untouched(job);
    clear_drain_tag(job.tag());
  end
endtask

// Refused: C 3 with 8 payload bits and TBS 8, whose 16 CRC bits fill blocks 1 and 2, and C 255
// with 16 payload bits and TBS 4,056, whose 24 CRC bits span the last two blocks, and an encode
// job of the first kind. Taken: C 2 with 16 payload bits and TBS 16, whose CRC fills the last
// block exactly; it must write bytes 0 and 1 alone.
task automatic test_desc_crc_spread();
  mz_job job;
  mz_job encode;
  longint unsigned out;
  byte fill[$];
  setup_queue(0);
  spread_case(spread_job("spread_c3", 0, 3, 8, 8, 200), MZ_DE_TBS, "C 3, CRC in blocks 1 and 2");
  spread_case(spread_job("spread_c255", 0, 255, 16, 4056, 64), MZ_DE_TBS, "C 255, CRC in the last two blocks");

  // Taken, with the rest of its output beat filled
  job = spread_job("spread_c2", 0, 2, 16, 16, 200);
  place(job, 0);
  out = job.out_addr();
  for (int i = 2; i < 64; i++) begin
    fill.push_back(8'($urandom()));
    ddr.write_byte(out + i, fill[i-2]);
  end
  host.submit(job);
  check(job.exp_desc_err == 0 && job.exp_status == MZ_ST_OK, $sformatf(
        "%s: the model gives code %0d and status %0d, the case needs a decoded block", job.describe(),
        job.exp_desc_err, job.exp_status));
  source.send(job, 0, job.packet_len.size());
  wait_done(job, 40000);
  host.compare_bytes({job.name, " bytes past the transport block"}, out + 2, fill);

  // Encode job with the CRC over two blocks
  encode = spread_job("spread_enc_c3", 1, 3, 8, 8, 200);
  run_encode(encode, 0);
  check(encode.exp_desc_err == MZ_DE_TBS, $sformatf("%s: the model gives code %0d, the case needs 5",
                                                    encode.describe(), encode.exp_desc_err));
  wait_done(encode, 40000);
  check(encode.done && encode.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_TBS, $sformatf(
        "%s: DESC_ERR %0d, expected 5", encode.describe(), encode.seen_cpl[MZ_C_DESC_ERR+:8]));
  check(host.bytes_compared["transport block"] == 2, $sformatf("%0d transport block bytes compared, 2 expected",
                                                                host.bytes_compared["transport block"]));
endtask

task automatic run_test_faults(string name, output bit found);
  found = 1;
  case (name)
    "sq_head_reuse": test_sq_head_reuse();
    "abort_desc_err": test_abort_desc_err();
    "cq_retarget": test_cq_retarget();
    "desc_crc_spread": test_desc_crc_spread();
    default: found = 0;
  endcase
endtask

`else

task automatic run_test_faults(string name, output bit found);
  found = 0;
endtask

`endif
