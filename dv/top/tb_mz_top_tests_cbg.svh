// Top-level tests of code-block-group decode jobs

// HELPERS

// A CBG transmission: one packet per scheduled block, in index order
function automatic mz_job cbg_load(string case_name, int t);
  mz_job job = new();
  string folder = $sformatf("%s/%s/tx%0d", vector_dir, case_name, t);
  int fd;
  int next_beat = 0;
  logic [511:0] beat;
  logic [511:0] beats[$];
  fd = $fopen({folder, "/desc.hex"}, "r");
  if (fd == 0) $fatal(1, "no vectors in %s (run the vector step first)", folder);
  void'($fscanf(fd, "%h", job.desc));
  $fclose(fd);
  fd = $fopen({folder, "/llr.hex"}, "r");
  if (fd == 0) $fatal(1, "no LLRs in %s", folder);
  while ($fscanf(fd, "%h", beat) == 1) beats.push_back(beat);
  $fclose(fd);
  fd = $fopen({folder, "/tb.hex"}, "r");
  if (fd != 0) begin
    int value;
    while ($fscanf(fd, "%h", value) == 1) job.sent_tb.push_back(8'(value));
    $fclose(fd);
  end
  job.name = $sformatf("%s.tx%0d", case_name, t);
  job.index = ++job_counter;
  for (int p = 0; p < job.cprime(); p++) begin
    int e = job.e_of(job.block_of_packet(p));
    job.add_packet(e);
    for (int i = 0; i < e; i++) job.llr.push_back(beats[next_beat+i/64][8*(i%64)+:8]);
    next_beat += (e + 63) / 64;
  end
  if (next_beat != beats.size())
    $fatal(1, "%s: %0d beats in llr.hex, %0d expected", folder, beats.size(), next_beat);
  return job;
endfunction

// A later transmission of the transport block of first: its buffers, a tag and cookie of its own
function automatic void cbg_follow(mz_job job, mz_job first, int queue);
  job.index = ++job_counter;
  job.queue = queue;
  job.set_field(MZ_D_TAG, 8, next_tag);
  next_tag = next_tag % 250 + 1;
  job.set_field(MZ_D_COOKIE, 16, $urandom_range(16'hFFFF, 0));
  job.set_field(MZ_D_OUT_ADDR, 64, first.out_addr());
  job.set_field(MZ_D_CBS_ADDR, 64, first.cbs_addr());
  job.set_field(MZ_D_HARQ_ADDR, 64, first.harq_addr());
  job.set_field(MZ_D_IN_ADDR, 64, 0);
endfunction

// The model must give the outcome the scenario was built for, or the test would not test it
function automatic void cbg_expect(mz_job job, int status, int ack);
  check(job.exp_status == status && int'(job.exp_cpl[MZ_C_CBG_ACK+:8]) == ack, $sformatf(
        "%s: the model gives status %0d and CBG_ACK %h, the scenario needs %0d and %h", job.name,
        job.exp_status, job.exp_cpl[MZ_C_CBG_ACK+:8], status, ack));
endfunction

function automatic void cbg_check_seen(mz_job job);
  check(job.done && job.seen_cpl[MZ_C_STATUS+:8] == job.exp_status, $sformatf(
        "%s: status %0d seen, %0d expected", job.name, job.seen_cpl[MZ_C_STATUS+:8], job.exp_status));
  check(!job.exp_ctx_written || job.ctx_checked, $sformatf("%s: context not compared", job.name));
endfunction

// A transport block that ends OK holds the sent bytes, those of earlier transmissions included
function automatic void cbg_check_sent(mz_job job);
  byte sent[$] = job.sent_tb;
  check(sent.size() == job.tbs() / 8, $sformatf("%s: no sent transport block", job.name));
  host.compare_bytes({job.name, " whole transport block"}, job.out_addr(), sent, "transport block");
endfunction

task automatic cbg_run(mz_job job);
  run_job(job);
  wait_done(job);
  cbg_check_seen(job);
endtask

// A first transmission and one retransmission of a case, the retransmission ending OK
task automatic cbg_pair(string case_name, int q, int first_status, int first_ack, int ack_all);
  mz_job first = cbg_load(case_name, 0);
  mz_job retx = cbg_load(case_name, 1);
  place(first, q);
  cbg_run(first);
  cbg_expect(first, first_status, first_ack);
  cbg_follow(retx, first, q);
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_OK, ack_all);
  check(int'(retx.seen_cpl[MZ_C_CB_PASSED+:8]) == retx.cbs(), $sformatf("%s: CB_PASSED %0d of %0d",
        retx.name, retx.seen_cpl[MZ_C_CB_PASSED+:8], retx.cbs()));
  cbg_check_sent(retx);
endtask

// RANDOM MIX
// A CBG transport block posts each transmission after the record of the one before it, as
// software must, so it runs in a thread of its own while the mix goes on

int cbg_rounds_open;

function automatic bit cbg_mix_name(string name);
  for (int i = 0; i + 3 <= name.len(); i++) if (name.substr(i, i + 2) == "cbg") return 1;
  return 0;
endfunction

function automatic void cbg_mix_names(ref string names[$], ref int transmissions[$]);
  names.push_back("cbg_c10_n4");
  transmissions.push_back(2);
  names.push_back("cbg_c7_n6");
  transmissions.push_back(2);
endfunction

task automatic cbg_mix_round(string name, int count, int q);
  mz_job first = cbg_load(name, 0);
  cbg_rounds_open++;
  place(first, q);
  soft_draw(first, 0);
  run_job(first);
  wait_done(first);
  for (int t = 1; t < count; t++) begin
    mz_job job = cbg_load(name, t);
    cbg_follow(job, first, q);
    soft_draw(job, t);
    run_job(job);
    wait_done(job);
  end
  cbg_rounds_open--;
endtask

task automatic cbg_mix_start(string name, int count, int q);
  fork
    cbg_mix_round(name, count, q);
  join_none
  wait_cycles(1);
endtask

task automatic cbg_mix_wait();
  while (cbg_rounds_open != 0) @(posedge clk);
endtask

// TESTS

// A transport block through AWGN whose first transmission leaves some groups failed, then the
// retransmission of the groups that CBG_ACK does not acknowledge, combined with the stored buffers
task automatic test_cbg_retx();
  mz_job first;
  mz_job retx;
  int every;
  int ack;
  setup_queue(0);
  first = cbg_load("cbg_retx", 0);
  place(first, 0);
  cbg_run(first);
  every = (1 << first.groups()) - 1;
  ack = int'(first.seen_cpl[MZ_C_CBG_ACK+:8]);
  note($sformatf("%s: status %0d, CBG_ACK %h, CB_PASSED %0d of %0d", first.name,
                 first.seen_cpl[MZ_C_STATUS+:8], 8'(ack), first.seen_cpl[MZ_C_CB_PASSED+:8], first.cbs()));

  // the noise of this seed must leave failed and passed groups, or the case is not tested
  if (!passed(first.exp_status == MZ_ST_DECODE_FAIL && ack == int'(first.exp_cpl[MZ_C_CBG_ACK+:8]) &&
              ack != 0 && ack != every)) begin
    fail($sformatf("%s: CBG_ACK %h seen and %h from the model, status %0d. Case not reached: %s",
                   first.name, 8'(ack), first.exp_cpl[MZ_C_CBG_ACK+:8], first.exp_status,
                   "the noise of this vector seed leaves no mix of failed and passed groups"));
    return;
  end

  retx = cbg_load($sformatf("cbg_retx/nack%0h", every & ~ack), 0);
  cbg_follow(retx, first, 0);
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_OK, every);
  check(int'(retx.seen_cpl[MZ_C_CB_PASSED+:8]) == retx.cbs() && retx.seen_cpl[MZ_C_TB_CRC_OK] &&
        retx.seen_cpl[MZ_C_TB_CRC+:24] == 0, $sformatf("%s: CB_PASSED %0d of %0d, TB_CRC_OK %0b",
        retx.name, retx.seen_cpl[MZ_C_CB_PASSED+:8], retx.cbs(), retx.seen_cpl[MZ_C_TB_CRC_OK]));
  note($sformatf("%s: CBGTI %h, status %0d, CBG_ACK %h, CB_PASSED %0d of %0d", retx.name, 8'(retx.cbgti()),
                 retx.seen_cpl[MZ_C_STATUS+:8], retx.seen_cpl[MZ_C_CBG_ACK+:8],
                 retx.seen_cpl[MZ_C_CB_PASSED+:8], retx.cbs()));
  cbg_check_sent(retx);
endtask

// Every grouping case, one transport block at a time, alternating between two queues
string cbg_grouping_names[6] = '{"cbg_c3_n8", "cbg_c1_n2", "cbg_c8_n4", "cbg_c4_n2", "cbg_c7_n6", "cbg_c9_n8"};
int cbg_grouping_first_ack[6] = '{8'b011, 8'b0, 8'b1100, 8'b01, 8'b011110, 8'h7F};
int cbg_grouping_all_ack[6] = '{8'b111, 8'b1, 8'hF, 8'b11, 8'h3F, 8'hFF};

task automatic test_cbg_groupings();
  setup_queue(1);
  setup_queue(2);
  for (int n = 0; n < 6; n++) begin
    // The name is copied into a variable before the call. Verilator wraps an element of a string
    // array in a range check, and inside the wait on a task that temporary was freed through the
    // wrong object by GCC 12, which ended the Verilator run on a heap error.
    string name = cbg_grouping_names[n];
    cbg_pair(name, 1 + n % 2, MZ_ST_DECODE_FAIL, cbg_grouping_first_ack[n],
             cbg_grouping_all_ack[n]);
  end
endtask

// Context read error, mismatched header, context write error, then DR20
task automatic test_cbg_ctx_errors();
  mz_job first;
  mz_job retx;
  bit [31:0] data;
  check_counters_at_end = 0;
  setup_queue(0);

  // read error: group 1 counts as failed
  first = cbg_load("cbg_ctx", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 0);
  ddr.inject(retx.ctx_addr(), 64, 0, 1, "context read");
  retx.ctx_rd_err = 1;
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_DECODE_FAIL, 8'b01);
  check(ddr.injection_hits("context read") == 1, "context read error never hit");
  check(retx.seen_cpl[MZ_C_CBG_CTX_ERR], "CBG_CTX_ERR not set after a context read error");
  host.read32(MZ_R_CNT_AXI_ERR, data);
  check(data == 1, $sformatf("CNT_AXI_ERR %0d after one failed context read", data));
  host.read32(MZ_R_ERR, data);
  check(data[11:0] == 0, $sformatf("ERR %h after a context read error, which sets no bit", data));

  // header of another transport block size
  first = cbg_load("cbg_ctx", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 0);
  ddr.write_byte(first.ctx_addr() + MZ_X_TBS / 8, ddr.read_byte(first.ctx_addr() + MZ_X_TBS / 8) ^ 8'h08);
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_DECODE_FAIL, 8'b01);
  check(retx.seen_cpl[MZ_C_CBG_CTX_ERR], "CBG_CTX_ERR not set by a header of another TBS");

  // header of another C
  first = cbg_load("cbg_ctx", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 0);
  ddr.write_byte(first.ctx_addr() + MZ_X_C / 8, 8'd5);
  cbg_run(retx);
  check(retx.seen_cpl[MZ_C_CBG_CTX_ERR], "CBG_CTX_ERR not set by a header of another C");

  // context write error: status 4, the context rewritten with the carried group emptied
  first = cbg_load("cbg_ctx", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_ctx", 1);
  cbg_follow(retx, first, 0);
  ddr.inject(retx.ctx_addr(), 64, 1, 1, "context write");
  retx.data_wr_err = 1;
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_WRITE_ERR, 8'b10);
  check(ddr.injection_hits("context write") == 1, "context write error never hit");
  host.read32(MZ_R_ERR, data);
  check(data[10], "ERR[10] not set by a context write error");

  // DR20: a hard-bit burst of the first transmission fails, the retransmission of group 1 passes
  // and must not report OK
  first = cbg_load("cbg_dr20", 0);
  place(first, 0);
  ddr.inject(first.out_addr(), 12, 1, 1, "DR20 hard bits");
  first.data_wr_err = 1;
  cbg_run(first);
  cbg_expect(first, MZ_ST_WRITE_ERR, 8'b0);
  check(ddr.injection_hits("DR20 hard bits") == 1, "DR20 hard-bit write error never hit");
  retx = cbg_load("cbg_dr20", 1);
  cbg_follow(retx, first, 0);
  cbg_run(retx);
  cbg_expect(retx, MZ_ST_DECODE_FAIL, 8'b10);
  host.write32(MZ_R_ERR, 32'h700);
endtask

// DR22: CBG first transmission, whole-block retransmission with every group, then one group
task automatic test_cbg_dr22();
  mz_job tx[3];
  int status[3] = '{MZ_ST_DECODE_FAIL, MZ_ST_DECODE_FAIL, MZ_ST_OK};
  int ack[3] = '{8'b00, 8'b01, 8'b11};
  setup_queue(0);
  for (int t = 0; t < 3; t++) begin
    tx[t] = cbg_load("cbg_dr22", t);
    if (t == 0) place(tx[t], 0);
    else cbg_follow(tx[t], tx[0], 0);
    cbg_run(tx[t]);
    cbg_expect(tx[t], status[t], ack[t]);
  end
  check(!tx[1].exp_ctx_read && tx[2].exp_ctx_read, "DR22: context reads of the model");
  cbg_check_sent(tx[2]);
endtask

// Abort of queue 1 while a CBG retransmission is in the middle of its blocks, then the same groups
// again with NEW_DATA, because the aborted blocks' HARQ areas are undefined. Blocks 6 and 7 have
// not arrived at the abort, so the job cannot have completed and must write the aborted context.
task automatic test_cbg_abort();
  mz_job first;
  mz_job retx;
  mz_job again;
  bit [31:0] data;
  check_counters_at_end = 0;
  setup_queue(1);
  first = cbg_load("cbg_c10_n4", 0);
  place(first, 1);
  cbg_run(first);
  retx = cbg_load("cbg_c10_n4", 1);
  cbg_follow(retx, first, 1);
  retx.outcome = OUTCOME_ABORT;
  source.pause_job = retx.index;
  source.pause_packet = 3;
  source.pause_beat = 1;
  run_job(retx);
  while (!source.paused) @(posedge clk);
  wait_cycles(300);
  set_queue_enable(1, 1, 1);
  source.release_pause();
  wait_done(retx);
  check(retx.ctx_checked, "context of the aborted job not compared");
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  wait_cycles(100);
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entries after the aborted job's packets");
  restart_queue(1);

  again = cbg_load("cbg_c10_n4", 1);
  cbg_follow(again, first, 1);
  again.set_field(MZ_D_NEW_DATA, 1, 1);
  cbg_run(again);
  cbg_expect(again, MZ_ST_OK, 8'hF);
  cbg_check_sent(again);
endtask

// DR23, HARQ_KEEP and the NEW_DATA flush with CBG_EN, then a queue-0 job in the middle of a CBG job
task automatic test_cbg_soft_keep();
  mz_job first;
  mz_job retx;
  mz_job flush;
  mz_job long_job;
  mz_job urgent;
  longint unsigned urgent_status;
  int ended_before;
  int ended_ahead;
  setup_queue(0);
  setup_queue(1);

  // DR23: the retransmission of block 1 writes its E bytes at IN_ADDR and nothing else
  first = cbg_load("cbg_dr23", 0);
  place(first, 0);
  soften(first);
  cbg_run(first);
  retx = cbg_load("cbg_dr23", 1);
  cbg_follow(retx, first, 0);
  retx.set_field(MZ_D_SOFT_EN, 1, 1);
  retx.set_field(MZ_D_IN_ADDR, 64, first.in_addr());
  check(retx.g() == retx.e_of(1), "DR23: G of the retransmission");
  cbg_run(retx);
  check(soft_blocks_seen(retx) == 1, "DR23: soft output of block 1 not compared");

  // HARQ_KEEP on a CBG retransmission with soft output, then NEW_DATA as the flush
  first = cbg_load("cbg_keep", 0);
  place(first, 0);
  cbg_run(first);
  retx = cbg_load("cbg_keep", 1);
  cbg_follow(retx, first, 0);
  retx.set_field(MZ_D_IN_ADDR, 64, alloc(retx.g()));
  cbg_run(retx);
  check(host.keep_areas_checked > 0, "HARQ area of the HARQ_KEEP job not checked");
  check(soft_blocks_seen(retx) == 2, "soft output of the HARQ_KEEP job not compared");
  flush = cbg_load("cbg_keep", 2);
  cbg_follow(flush, first, 0);
  cbg_run(flush);

  // queue 0 behind a queue-1 CBG job that still has packets to come. Without early termination
  // every queue-1 block runs 20 iterations and the queue-0 block at most 6.
  long_job = cbg_load("cbg_c10_n4", 0);
  place(long_job, 1);
  long_job.set_field(MZ_D_MAX_ITER, 8, 20);
  long_job.set_field(MZ_D_TERM_EN, 1, 0);
  urgent = cbg_load("cbg_c1_n2", 0);
  place(urgent, 0);
  host.submit(long_job);
  source.send(long_job, 0, 4);
  while (long_job.packets_sent < 2) @(posedge clk);
  host.submit(urgent);
  source.send(urgent, 0, 1);
  source.send(long_job, 4, long_job.packet_len.size() - 4);
  wait_done(urgent);
  wait_done(long_job);
  cbg_check_seen(urgent);
  cbg_check_seen(long_job);

  // Order at the memory port. The source sends queue-1 packets 0 to 3 ahead of the queue-0 packet,
  // so with no more than one of them ended at its first beat every engine was busy and a queue-1
  // block waited. Only the blocks then decoding may end ahead of the queue-0 block.
  urgent_status = ddr.granule_written[urgent.cbs_addr() >> 4];
  ended_before = status_writes_between(1, 0, urgent.first_beat_cycle);
  ended_ahead = status_writes_between(1, urgent.first_beat_cycle, urgent_status);
  $display("CBG QUEUE 0: queue-0 first beat at %0d, its status at %0d; %0d queue-1 blocks ended before the beat, %0d between",
           urgent.first_beat_cycle, urgent_status, ended_before, ended_ahead);
  check(4 - ended_before > NUM_ENGINES, "case not reached: no queue-1 block waited at the queue-0 packet");
  check(ended_ahead <= NUM_ENGINES, $sformatf(
        "%0d queue-1 blocks ended between the queue-0 first beat and its status, at most %0d were decoding",
        ended_ahead, NUM_ENGINES));
  check(urgent.done_cycle < long_job.done_cycle, "the queue-1 record came before the queue-0 record");
endtask

// Checks 13 to 16 alone and together with check 6, each job's packets drained (DR24). The
// packets go out before the next job's, whose completion shows that they were taken.
task automatic test_cbg_desc_checks();
  string fields[$];
  int values[$];
  int codes[$];
  int counts[$];
  setup_queue(0);
  // name, value, with check 6 broken too, code, drain count
  fields = '{"CBG_MAX", "CBG_MAX", "CBGTI", "CBGTI", "CBGTI", "CBGTI", "EA_COUNT", "EA_COUNT", "DR24", "EA"};
  values = '{3, 3, 0, 0, 8'h10, 8'h10, 4, 4, 0, 241};
  codes = '{13, 13, 14, 14, 15, 15, 16, 16, 14, 6};
  counts = '{'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 'hFFFF, 3};
  foreach (fields[n]) begin
    mz_job bad = cbg_load("cbg_desc", 0);
    mz_job after = cbg_load("cbg_c1_n2", 0);
    int index;
    place(bad, 0);
    case (fields[n])
      "CBG_MAX": bad.set_field(MZ_D_CBG_MAX, 4, values[n]);
      "CBGTI": bad.set_field(MZ_D_CBGTI, 8, values[n]);
      "EA_COUNT": begin
        bad.set_field(MZ_D_CBGTI, 8, 1);
        bad.set_field(MZ_D_EA_COUNT, 8, values[n]);
      end
      "DR24": begin
        bad.set_field(MZ_D_CBGTI, 8, 0);
        bad.set_field(MZ_D_EA_COUNT, 8, 5);
      end
      default: begin
        bad.set_field(MZ_D_CBGTI, 8, 1);
        bad.set_field(MZ_D_EA_COUNT, 8, 3);
      end
    endcase
    if (fields[n] == "EA" || n % 2 == 1) bad.set_field(MZ_D_EA, 16, 241);
    random_packets(bad, 4, 240);
    host.submit(bad);
    wait_done(bad);
    check(bad.exp_desc_err == codes[n], $sformatf("%s: the model gives code %0d, the case needs %0d",
                                                  bad.name, bad.exp_desc_err, codes[n]));
    check(bad.seen_cpl[MZ_C_DESC_ERR+:8] == codes[n], $sformatf("%s %0d%s: code %0d, expected %0d",
          fields[n], values[n], n % 2 == 1 ? " with check 6" : "", bad.seen_cpl[MZ_C_DESC_ERR+:8], codes[n]));
    find_drain(bad.tag(), counts[n], index);
    check(index >= 0, $sformatf("%s %0d: no drain entry for tag %0d with count %h", fields[n], values[n],
                                bad.tag(), counts[n]));
    source.send(bad, 0, counts[n] == 3 ? 3 : 4);
    place(after, 0);
    run_job(after);
    wait_done(after);
    check(bad.packets_sent == (counts[n] == 3 ? 3 : 4), $sformatf("%s %0d: %0d packets taken", fields[n],
          values[n], bad.packets_sent));
    wait_cycles(20);
    // A count of 0xFFFF never runs out, so software clears that entry once the packets are gone
    if (counts[n] == 'hFFFF) begin
      find_drain(bad.tag(), counts[n], index);
      check(index >= 0, $sformatf("%s %0d: drain entry of count FFFF gone by itself", fields[n], values[n]));
      clear_drain_tag(bad.tag());
    end
    expect_reg(MZ_R_DRAIN, 32'hFF, 0, $sformatf("drain entry after %s %0d", fields[n], values[n]));
  end
endtask

task automatic run_test_cbg(string name, output bit found);
  found = 1;
  case (name)
    "cbg_retx": test_cbg_retx();
    "cbg_groupings": test_cbg_groupings();
    "cbg_ctx_errors": test_cbg_ctx_errors();
    "cbg_dr22": test_cbg_dr22();
    "cbg_abort": test_cbg_abort();
    "cbg_soft_keep": test_cbg_soft_keep();
    "cbg_desc_checks": test_cbg_desc_checks();
    default: found = 0;
  endcase
endtask
