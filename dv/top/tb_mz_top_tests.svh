// HELPERS

task automatic set_queue_enable(int q, bit enable, bit abort = 0);
  host.qwrite(q, MZ_RQ_CTRL, {30'b0, abort, enable});
endtask

task automatic read_drain(output int valid_count, output bit [7:0] valid, output bit [31:0] entries[8]);
  bit [31:0] data;
  host.read32(MZ_R_DRAIN, data);
  valid = data[7:0];
  valid_count = $countones(valid);
  for (int i = 0; i < 8; i++) host.read32(MZ_R_DRAIN_TAG + 12'(4 * i), entries[i]);
endtask

// Index of the valid drain entry holding tag and count, or -1
task automatic find_drain(int tag, int count, output int index);
  int valid_count;
  bit [7:0] valid;
  bit [31:0] entries[8];
  read_drain(valid_count, valid, entries);
  index = -1;
  for (int i = 0; i < 8; i++)
  if (valid[i] && entries[i][7:0] == 8'(tag) && (count < 0 || entries[i][31:16] == 16'(count)))
    index = i;
endtask

task automatic clear_drain_tag(int tag);
  int valid_count;
  bit [7:0] valid;
  bit [31:0] entries[8];
  read_drain(valid_count, valid, entries);
  for (int i = 0; i < 8; i++)
  if (valid[i] && entries[i][7:0] == 8'(tag))
    host.write32(MZ_R_CMD, (1 << MZ_CMD_DRAIN_CLEAR) | (i << MZ_CMD_DRAIN_INDEX));
endtask

task automatic restart_queue(int q);
  set_queue_enable(q, 0, 0);
  host.qwrite(q, MZ_RQ_SQ_HEAD, host.sq_tail[q]);
  host.qwrite(q, MZ_RQ_CQ_TAIL, host.cq_head[q]);
  set_queue_enable(q, 1, 0);
  host.service_on[q] = 1;
  host.aborted_seen[q] = 0;
endtask

// A retransmission on queue q onto a stored buffer written by the model from transmission 0
task automatic retransmission(string case_name, int q, int t, output mz_job job);
  mz_job first = load(case_name, 0);
  place(first, q);
  preload(first);
  job = load(case_name, t);
  place(job, q);
  share_harq(job, first);
endtask

// Models reset with the block: in-flight jobs are dropped and their HARQ areas undefined
function automatic void forget_jobs();
  for (int q = 0; q < 8; q++) begin
    for (int i = 0; i < host.expected[q].size(); i++) begin
      mz_job job = host.expected[q][i];
      if (job.harq_en()) host.shadow_undefined[job.harq_addr()] = 1;
    end
    host.expected[q].delete();
  end
endfunction

// Register write and read of one register in the same cycle; the write is served first
task automatic lite_write_read_same_cycle(bit [11:0] addr, bit [31:0] data, output bit [31:0] read);
  bit aw_done = 0;
  bit w_done = 0;
  bit b_done = 0;
  bit ar_done = 0;
  bit r_done = 0;
  int waited = 0;
  host.bus.get();
  axil.awvalid <= 1'b1;
  axil.awaddr <= addr;
  axil.awprot <= 3'b000;
  axil.wvalid <= 1'b1;
  axil.wdata <= data;
  axil.wstrb <= 4'hF;
  axil.bready <= 1'b1;
  axil.arvalid <= 1'b1;
  axil.araddr <= addr;
  axil.arprot <= 3'b000;
  axil.rready <= 1'b1;
  read = '0;
  while (!(b_done && r_done) && waited < 1000) begin
    @(posedge clk);
    waited++;
    if (axil.awvalid && axil.awready) begin
      aw_done = 1;
      axil.awvalid <= 1'b0;
    end
    if (axil.wvalid && axil.wready) begin
      w_done = 1;
      axil.wvalid <= 1'b0;
    end
    if (axil.arvalid && axil.arready) begin
      ar_done = 1;
      axil.arvalid <= 1'b0;
    end
    if (axil.bvalid && axil.bready) begin
      b_done = 1;
      axil.bready <= 1'b0;
      check(axil.bresp == 0, "first-cycle register write: BRESP not OKAY");
    end
    if (axil.rvalid && axil.rready) begin
      r_done = 1;
      read = axil.rdata;
      axil.rready <= 1'b0;
      check(axil.rresp == 0, "first-cycle register read: RRESP not OKAY");
    end
  end
  check(b_done && r_done, "first-cycle register write and read not both answered");
  host.bus.put();
endtask

function automatic string gbps(real bits, real cycles);
  return $sformatf("%0.3f bits per cycle, %0.3f Gb/s at 384 MHz", bits / cycles,
                   bits / cycles * 0.384);
endfunction

// TESTS

// Models against the loop-back stand-in
task automatic test_loopback();
`ifdef MZ_LOOPBACK
  bit [31:0] data;
  mz_job job;
  check_idle_at_end = 0;
  check_counters_at_end = 0;
  host.read32(MZ_R_ID, data);
  check(data == MZ_ID_VALUE, $sformatf("ID %h", data));
  setup_queue(3, 8, 8);
  host.qread(3, MZ_RQ_SQ_SIZE, data);
  check(data == 8, $sformatf("SQ_SIZE read back %0d", data));
  host.qread(3, MZ_RQ_SQ_BASE_LO, data);
  check(data == host.sq_base[3][31:0], "SQ_BASE_LO read back");
  host.write32(12'h3F0, 32'hA5A5_0000, 4'b1100);
  host.write32(12'h3F0, 32'h0000_5A5A, 4'b0011);
  host.read32(12'h3F0, data);
  check(data == 32'hA5A5_5A5A, $sformatf("strobed register writes read back %h", data));

  // Ring round trip: records written where the block would write them
  for (int n = 0; n < 3; n++) begin
    job = load("top_small", 0);
    place(job, 3);
    host.submit(job);
    for (int i = 0; i < 64; i++) begin
      check(ddr.read_byte(host.sq_base[3] + 64 * job.sq_index + i) == job.desc[8*i+:8],
            "descriptor in the submission ring");
      ddr.write_byte(host.cq_base[3] + 64 * job.sq_index + i, job.exp_cpl[8*i+:8]);
    end
    foreach (job.exp_tb[i]) ddr.write_byte(job.out_addr() + i, job.exp_tb[i]);
    if ($test$plusargs("CORRUPT") && n == 1) ddr.write_byte(job.out_addr() + 3, ~job.exp_tb[3]);
    foreach (job.exp_cbs[i]) ddr.write_byte(job.cbs_addr() + i, job.exp_cbs[i]);
    foreach (job.exp_harq[i]) ddr.write_byte(job.harq_addr() + i, job.exp_harq[i]);
    u_dut.registers[(MZ_R_QUEUE+3*MZ_R_QUEUE_STRIDE+MZ_RQ_CQ_TAIL)>>2] = job.sq_index + 1;
    wait_done(job, 5000);
  end

  // Stream
  job = load("top_c2_bg2", 0);
  place(job, 0);
  source.send(job, 0, job.packet_len.size());
  while (source.busy()) @(posedge clk);
  wait_cycles(5);
  check(u_dut.beats_taken == job.total_beats(), $sformatf("sink took %0d beats of %0d",
                                                          u_dut.beats_taken, job.total_beats()));
  check(u_dut.packets_taken == job.packet_len.size(), "sink packet count");

  // Memory round trip, with one read range failing
  ddr.allow_write(64'h0000_0007_0000_0000, 64 * 4200, "scratch");
  ddr.allow_read(64'h0000_0007_0000_0000, 64 * 4200, "scratch");
  ddr.inject(64'h0000_0007_0000_0000 + 64 * 2000, 64 * 300, 0, -1, "scratch read");
  u_dut.master_enable = 1;
  while (u_dut.bursts_read < u_dut.total_bursts && cycle < 200000) @(posedge clk);
  check(u_dut.bursts_read == u_dut.total_bursts, $sformatf("%0d of %0d bursts read back",
                                                           u_dut.bursts_read, u_dut.total_bursts));
  check(u_dut.data_errors == 0, $sformatf("%0d read-back mismatches", u_dut.data_errors));
  check(ddr.max_reads_out > 1 && ddr.max_writes_out > 1, "memory model never overlapped bursts");
  check(u_dut.error_responses > 0 && ddr.injection_hits("scratch read") > 0,
        "injected read error never seen by the master");
  note($sformatf("loop-back: %0d bursts, %0d error responses", u_dut.bursts_read,
                 u_dut.error_responses));
`else
  fail("the loopback test runs only against the loop-back stand-in");
`endif
endtask

// Every vector through the model: a passed job must give back the transport block sent
task automatic test_model_vectors();
  string names[$] = '{"top_small", "top_c2_bg2", "top_c2_bg2_noisy", "top_c3_bg1", "top_z208_c2",
                      "top_qm1", "top_qm2", "top_qm4", "top_qm6", "top_qm8", "top_rv_chain",
                      "top_lbrm_rv3", "top_lbrm_odd", "top_zc2_bg1", "top_zc2_bg2", "top_repeat",
                      "top_harq_retx", "top_crc16", "top_crc16_c1_bg1", "top_crc24a",
                      "top_crc24a_c2", "top_full_rv2", "top_abort", "top_abort_c2", "top_latency",
                      "top_tput"};
  int passed = 0;
  check_idle_at_end = 0;
  check_counters_at_end = 0;
  foreach (names[n]) begin
    mz_job first = load(names[n], 0);
    place(first, 0);
    host.predict(first);
    check(first.exp_desc_err == 0, $sformatf("%s refused by the model with code %0d", first.name,
                                             first.exp_desc_err));
    check(first.exp_tb.size() == first.tbs() / 8 && first.sent_tb.size() == first.tbs() / 8,
          $sformatf("%s: %0d and %0d transport block bytes", first.name, first.exp_tb.size(),
                    first.sent_tb.size()));
    if (first.exp_status == MZ_ST_OK) begin
      passed++;
      check(first.exp_tb == first.sent_tb, $sformatf("%s passed with other bytes than sent",
                                                     first.name));
    end
    note($sformatf("%s: status %0d, %0d of %0d code blocks passed", first.name, first.exp_status,
                   first.exp_cpl[MZ_C_CB_PASSED+:8], first.cbs()));
  end
  check(passed > names.size() / 2, $sformatf("only %0d of %0d vectors decode", passed, names.size()));
endtask

// Register file rules: unmapped offsets, strobes, write-one-to-clear, ring
// pointers locked while enabled, counters cleared by a write, ring size at enable
task automatic test_registers();
  bit [31:0] data;
  bit [11:0] unmapped[5] = '{12'h01C, 12'h03C, 12'h0FC, 12'h134, 12'h33C};
  check_after_reset();
  foreach (unmapped[i]) begin
    host.write32(unmapped[i], 32'hFFFF_FFFF);
    expect_reg(unmapped[i], '1, 0, "unmapped offset");
  end
  host.qwrite(4, MZ_RQ_SQ_BASE_LO, 32'h1234_5640);
  host.write32(host.qreg(4, MZ_RQ_SQ_BASE_LO), 32'hAB00_0000, 4'b1000);
  expect_reg(host.qreg(4, MZ_RQ_SQ_BASE_LO), '1, 32'hAB34_5640, "SQ_BASE_LO after a one-byte write");
  host.qwrite(4, MZ_RQ_SQ_BASE_HI, 32'h0000_0007);
  expect_reg(host.qreg(4, MZ_RQ_SQ_BASE_HI), '1, 32'h7, "SQ_BASE_HI");
  host.qwrite(4, MZ_RQ_CQ_SIZE, 1234);
  expect_reg(host.qreg(4, MZ_RQ_CQ_SIZE), '1, 1234, "CQ_SIZE");
  host.qwrite(4, MZ_RQ_CQ_HEAD, 17);
  expect_reg(host.qreg(4, MZ_RQ_CQ_HEAD), '1, 17, "CQ_HEAD");
  host.qwrite(4, MZ_RQ_IRQ_EN, 1);
  expect_reg(host.qreg(4, MZ_RQ_IRQ_EN), 32'h1, 1, "IRQ_EN");
  host.write32(MZ_R_ID, 0);
  expect_reg(MZ_R_ID, '1, MZ_ID_VALUE, "ID after a write");
  host.write32(MZ_R_CNT_JOBS, 0);
  expect_reg(MZ_R_CNT_JOBS, '1, 0, "CNT_JOBS after a write");

  // A ring size below 2 at enable halts the queue with code 3
  host.qwrite(4, MZ_RQ_SQ_SIZE, 1);
  host.qwrite(4, MZ_RQ_CQ_SIZE, 8);
  host.qwrite(4, MZ_RQ_IRQ_EN, 0);
  set_queue_enable(4, 1);
  poll(host.qreg(4, MZ_RQ_STATUS), 32'hFF01, 32'h0301, 2000, data);
  host.read32(MZ_R_ERR, data);
  check(data[4], "ERR halted bit of queue 4 not set");

  // Ring pointers are locked while the queue is enabled
  setup_queue(0);
  host.qwrite(0, MZ_RQ_SQ_HEAD, 5);
  expect_reg(host.qreg(0, MZ_RQ_SQ_HEAD), '1, 0, "SQ_HEAD written while enabled");
  host.qwrite(0, MZ_RQ_CQ_TAIL, 5);
  expect_reg(host.qreg(0, MZ_RQ_CQ_TAIL), '1, 0, "CQ_TAIL written while enabled");
  host.qwrite(0, MZ_RQ_SQ_SIZE, 99);
  expect_reg(host.qreg(0, MZ_RQ_SQ_SIZE), '1, 16, "SQ_SIZE written while enabled");
  host.write32(MZ_R_CTRL, 1);
  expect_reg(MZ_R_CTRL, 32'h1, 1, "CTRL.STOP");
  host.write32(MZ_R_CTRL, 0);
endtask

// One queue, one code block, rv 0, without and then with HARQ
task automatic test_single_cb();
  mz_job job;
  check_after_reset();
  setup_queue(0);
  job = load("top_small", 0);
  place(job, 0);
  job.set_field(MZ_D_HARQ_EN, 1, 0);
  run_job(job);
  wait_done(job);
  job = load("top_small", 0);
  place(job, 0);
  soften(job);
  run_job(job);
  wait_done(job);
  check(soft_blocks_seen(job) == 1, "soft output not compared");
endtask

// Several multi-CB transport blocks on two queues, decode lengths mixed so that
// code blocks finish out of order on two engines. The noisy blocks fail at any cap, and the
// blocks without termination run to theirs, so both caps are kept low.
task automatic test_multi_cb();
  mz_job job;
  check_after_reset();
  setup_queue(0);
  setup_queue(2);
  job = load("top_c3_bg1", 0);
  place(job, 2);
  run_job(job);
  job = load("top_c2_bg2", 0);
  place(job, 2);
  run_job(job);
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  job = load("top_c2_bg2_noisy", 0);
  place(job, 2);
  job.set_field(MZ_D_MAX_ITER, 8, 6);
  run_job(job);
  job = load("top_c3_bg1", 0);
  place(job, 0);
  job.set_field(MZ_D_TERM_EN, 1, 0);
  job.set_field(MZ_D_MAX_ITER, 8, 4);
  run_job(job);
  wait_all();
  note_cb_statuses();

  // Outcomes the lowered caps must keep
  check(cbs_ending(0, 1, 1) > 0, "no block failed at its cap");
  check(cbs_ending(1, 1, 0) > 0, "no block without termination passed at its cap");
  check(cbs_ending(1, 0, 1) > 0, "no block terminated before its cap");
  check(status_writes_out_of_order() > 0, "every CB status was written in submission order");
endtask

// Pairs of code blocks whose status records were written in the other order than the
// blocks were submitted
function automatic int status_writes_out_of_order();
  longint unsigned written[$];
  int pairs = 0;
  foreach (host.jobs[j]) begin
    for (int r = 0; r < host.jobs[j].exp_num_cbs; r++) begin
      longint unsigned granule = (host.jobs[j].cbs_addr() + 16 * r) >> 4;
      written.push_back(ddr.granule_written.exists(granule) ? ddr.granule_written[granule] : 0);
    end
  end
  foreach (written[a]) for (int b = a + 1; b < written.size(); b++) if (written[b] < written[a]) pairs++;
  note($sformatf("%0d pairs of code blocks had their status written out of order", pairs));
  return pairs;
endfunction

// Every CB status record of the test as written, with the job's cap and termination enable
function automatic void note_cb_statuses();
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    if (!job.done || job.op() != 0 || job.exp_desc_err != 0) continue;
    for (int r = 0; r < job.exp_num_cbs; r++)
      note($sformatf("%s CB %0d (cap %0d, termination %0d): %s", job.describe(), r,
                     job.field(MZ_D_MAX_ITER, 8), job.field(MZ_D_TERM_EN, 1),
                     ed_status_text(ed_status_seen(job, r))));
  end
endfunction

// Code blocks of the test whose record shows this outcome, counted so that a test can require the
// cases it is written for
function automatic int cbs_ending(bit pass, bit at_cap, bit terminated);
  int count = 0;
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    if (!job.done || job.op() != 0 || job.exp_desc_err != 0) continue;
    if (job.field(MZ_D_TERM_EN, 1) != terminated) continue;
    for (int r = 0; r < job.exp_num_cbs; r++) begin
      logic [127:0] status = ed_status_seen(job, r);
      bit ended_at_cap = status[MZ_S_ITER+:8] == job.field(MZ_D_MAX_ITER, 8);
      if (status[MZ_S_PASS] == pass && ended_at_cap == at_cap) count++;
    end
  end
  return count;
endfunction

// K' - L not a multiple of 8 (TBS 8432, C = 2) is refused by check 5, and its packets drain
task automatic test_unaligned_cb();
  mz_job job;
  setup_queue(0);
  job = load("top_unaligned_c2", 0);
  place(job, 0);
  run_job(job);
  wait_done(job);
endtask

task automatic test_qm_all();
  mz_job job;
  string names[5] = '{"top_qm1", "top_qm2", "top_qm4", "top_qm6", "top_qm8"};
  setup_queue(0);
  foreach (names[i]) begin
    job = load(names[i], 0);
    place(job, 0);
    run_job(job);
  end
  wait_all();
endtask

// rv 0, 2, 3, 1 of one HARQ process back to back, each combining onto the
// write-back of the one before while it may still be in flight. The first two do not decode within
// the case's cap and are held to 3 iterations, and the last two decode once combined.
task automatic test_rv_all();
  mz_job first;
  mz_job job;
  setup_queue(0);
  first = load("top_rv_chain", 0);
  place(first, 0);
  first.set_field(MZ_D_MAX_ITER, 8, 3);
  run_job(first);
  for (int t = 1; t < 4; t++) begin
    job = load("top_rv_chain", t);
    place(job, 0);
    share_harq(job, first);
    if (t == 1) job.set_field(MZ_D_MAX_ITER, 8, 3);
    run_job(job);
  end
  wait_all();
  note_cb_statuses();
  check(cbs_ending(0, 1, 1) == 2, "the first two transmissions did not both fail at their cap");
  check(cbs_ending(1, 0, 1) == 2, "the last two transmissions did not both decode before the cap");
endtask

task automatic test_lbrm_rv3();
  mz_job first;
  mz_job job;
  setup_queue(0);
  first = load("top_lbrm_rv3", 0);
  place(first, 0);
  run_job(first);
  job = load("top_lbrm_rv3", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  first = load("top_lbrm_odd", 0);
  place(first, 0);
  run_job(first);
  job = load("top_lbrm_odd", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  first = load("top_z208_c2", 0);
  place(first, 0);
  run_job(first);
  job = load("top_z208_c2", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  wait_all();
endtask

task automatic test_zc2_filler();
  mz_job first;
  mz_job job;
  setup_queue(0);
  first = load("top_zc2_bg1", 0);
  place(first, 0);
  run_job(first);
  job = load("top_zc2_bg1", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  job = load("top_zc2_bg2", 0);
  place(job, 0);
  run_job(job);
  wait_all();
endtask

// E above Ncb, so later laps add onto the same positions
task automatic test_repetition();
  mz_job first;
  mz_job job;
  setup_queue(1);
  first = load("top_repeat", 0);
  place(first, 1);
  run_job(first);
  job = load("top_repeat", 1);
  place(job, 1);
  share_harq(job, first);
  run_job(job);
  wait_all();
endtask

// New data over a stored buffer full of other values, a combining retransmission,
// and a job without HARQ that must leave the area alone
task automatic test_harq_new_data();
  mz_job first;
  mz_job job;
  setup_queue(0);
  first = load("top_harq_retx", 0);
  place(first, 0);
  for (int i = 0; i < first.cbs() * first.stride(); i++) begin
    byte value = 8'($urandom());
    ddr.write_byte(first.harq_addr() + i, value);
    host.shadow[first.harq_addr()+i] = value;
  end
  run_job(first);
  job = load("top_harq_retx", 1);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  wait_all();
  job = load("top_harq_retx", 2);
  place(job, 0);
  share_harq(job, first);
  job.set_field(MZ_D_HARQ_EN, 1, 0);
  run_job(job);
  wait_done(job);
  for (int i = 0; i < first.cbs() * first.stride(); i++) begin
    longint unsigned addr = first.harq_addr() + i;
    if (ddr.read_byte(addr) !== host.shadow[addr]) begin
      fail($sformatf("HARQ byte %0d changed by a job without HARQ", i));
      break;
    end
  end
  job = load("top_harq_retx", 2);
  place(job, 0);
  share_harq(job, first);
  run_job(job);
  wait_all();
endtask

task automatic test_crc_types();
  mz_job job;
  string names[4] = '{"top_crc16", "top_crc16_c1_bg1", "top_crc24a", "top_crc24a_c2"};
  setup_queue(0);
  foreach (names[i]) begin
    job = load(names[i], 0);
    place(job, 0);
    run_job(job);
  end
  wait_all();
endtask

// Four queues, packets of different queues interleaved at packet boundaries
task automatic test_mixed_queues();
  string names[5] = '{"top_small", "top_qm2", "top_zc2_bg2", "top_c2_bg2", "top_qm4"};
  mz_job per_queue[4][$];
  int sent[4];
  int pending;
  check_after_reset();
  for (int q = 0; q < 4; q++) setup_queue(q, 8, 8);
  for (int n = 0; n < 12; n++) begin
    int q = $urandom_range(3, 0);
    mz_job job = load(names[$urandom_range(4, 0)], 0);
    place(job, q);
    host.submit(job);
    per_queue[q].push_back(job);
  end
  foreach (sent[q]) sent[q] = 0;
  pending = 12;
  while (pending != 0) begin
    int q = $urandom_range(3, 0);
    if (per_queue[q].size() != 0) begin
      mz_job job = per_queue[q][0];
      source.send(job, sent[q], 1);
      sent[q]++;
      if (sent[q] == job.packet_len.size()) begin
        void'(per_queue[q].pop_front());
        sent[q] = 0;
        pending--;
      end
    end
  end
  wait_all();
endtask

// The jobs drawn for the seed of the run, from the folder that +MIX names below the vectors,
// join the named cases of a random mix
function automatic void add_drawn_jobs(ref string names[$], ref int transmissions[$]);
  string folder;
  string line;
  string name;
  int count;
  int drawn = 0;
  int fd;
  if (!$value$plusargs("MIX=%s", folder)) return;
  fd = $fopen({vector_dir, "/", folder, "/mix.txt"}, "r");
  if (fd == 0) $fatal(1, "no drawn jobs in %s/%s", vector_dir, folder);
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s %d", name, count) != 2) $fatal(1, "%s/mix.txt: unparsed line %s", folder, line);
    names.push_back(name);
    transmissions.push_back(count);
    drawn++;
  end
  $fclose(fd);
  $display("mix: %0d jobs drawn in %s", drawn, folder);
endfunction

// Random jobs over four queues: HARQ processes stay on one queue, so every retransmission
// combines onto the write-back before it
task automatic test_random_mix();
  string names[$] = '{"top_small", "top_c2_bg2", "top_qm1", "top_qm6", "top_qm8", "top_rv_chain",
                      "top_lbrm_odd", "top_zc2_bg1", "top_zc2_bg2", "top_repeat", "top_harq_retx",
                      "top_crc16", "top_z208_c2"};
  int transmissions[$] = '{1, 2, 1, 1, 1, 4, 2, 2, 1, 2, 3, 1, 2};
  int rounds = 12;
  void'($value$plusargs("ROUNDS=%d", rounds));
  add_drawn_jobs(names, transmissions);
  cbg_mix_names(names, transmissions);
  for (int q = 0; q < 4; q++) setup_queue(q, 8, 4);
  for (int n = 0; n < rounds; n++) begin
    int pick = $urandom_range(names.size() - 1, 0);
    int q = $urandom_range(3, 0);
    mz_job first;
    note($sformatf("mix round %0d: %s, %0d transmissions on queue %0d", n, names[pick],
                   transmissions[pick], q));
    if (cbg_mix_name(names[pick])) begin
      cbg_mix_start(names[pick], transmissions[pick], q);
      continue;
    end
    first = load(names[pick], 0);
    place(first, q);
    soft_draw(first, 0);
    run_job(first);
    for (int t = 1; t < transmissions[pick]; t++) begin
      mz_job job = load(names[pick], t);
      place(job, q);
      share_harq(job, first);
      soft_draw(job, t);
      run_job(job);
    end
    if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(3000, 0));
  end
  cbg_mix_wait();
  wait_all();
  soft_require_mix();
endtask

// A completion ring of two entries holds one record: later records wait, none is lost
task automatic test_cq_full();
  mz_job jobs[$];
  bit [31:0] data;
  setup_queue(1, 16, 2);
  host.service_on[1] = 0;
  for (int n = 0; n < 6; n++) begin
    mz_job job = load(n % 2 ? "top_zc2_bg2" : "top_small", 0);
    place(job, 1);
    run_job(job);
    jobs.push_back(job);
  end
  poll(host.qreg(1, MZ_RQ_CQ_TAIL), '1, 1, 200000, data);
  wait_cycles(6000);
  host.qread(1, MZ_RQ_CQ_TAIL, data);
  check(data == 1, $sformatf("CQ_TAIL %0d with a full ring of two entries", data));
  host.qread(1, MZ_RQ_STATUS, data);
  check(data[MZ_QSTATUS_BUSY], "queue not busy while its records are held");
  check(axil.irq[1] === 1'b1, "no interrupt with a record waiting");
  host.service_on[1] = 1;
  wait_all();
endtask

// Reset in mid-traffic with the models, then an access on every port in the first
// cycle after reset
task automatic test_reset_mid();
  mz_job job;
  mz_job early;
  bit [31:0] data;
  setup_queue(0);
  setup_queue(1);
  for (int n = 0; n < 4; n++) begin
    job = load(n % 2 ? "top_c2_bg2" : "top_c3_bg1", 0);
    place(job, n % 2);
    run_job(job);
  end
  wait_cycles(2500);
  check(ddr.outstanding() != 0 || source.busy(), "no traffic in flight at the reset");

  @(posedge clk);
  rst_n <= 1'b0;
  host.reset();
  wait_cycles(3);
  forget_jobs();
  queues_used.delete();

  // A packet waits at the ingress, its job is posted after reset
  early = load("top_small", 0);
  place(early, 0);
  source.gap_pct = 0;
  source.send(early, 0, early.packet_len.size());
  ddr.ar_ready_pct = 100;
  ddr.aw_ready_pct = 100;
  ddr.w_ready_pct = 100;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  lite_write_read_same_cycle(host.qreg(5, MZ_RQ_IRQ_EN), 32'h1, data);
  check(data[0] == 1'b1, "register read in the cycle of a write to it did not see the write");
  check(early.beats_sent == 0, "a beat was taken with no job posted");
  ddr.ar_ready_pct = 80;
  ddr.aw_ready_pct = 80;
  ddr.w_ready_pct = 85;
  source.gap_pct = 10;
  host.qwrite(5, MZ_RQ_IRQ_EN, 0);

  check_after_reset();
  setup_queue(0);
  host.submit(early);
  wait_done(early);
  for (int n = 0; n < 3; n++) begin
    job = load(n % 2 ? "top_c2_bg2" : "top_qm4", 0);
    place(job, n % 2);
    if (n == 1) setup_queue(1);
    run_job(job);
  end
  wait_all();
endtask

// A bad descriptor whose packets follow, then a queue-0 job behind them
task automatic test_bad_desc_drain();
  mz_job bad;
  mz_job job;
  int index;
  setup_queue(0);
  setup_queue(1);
  bad = load("top_abort_c2", 0);
  place(bad, 1);
  bad.set_field(MZ_D_QM, 4, 6);
  bad.set_field(MZ_D_EA, 16, 16900);
  bad.set_field(MZ_D_EB, 16, 16900);
  random_packets(bad, bad.cbs(), 16900);
  host.submit(bad);
  wait_done(bad);
  check(bad.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_DESC_ERR && bad.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_E,
        "bad descriptor not completed with error code 6");
  find_drain(bad.tag(), bad.cbs(), index);
  check(index >= 0, $sformatf("no drain entry for tag %0d with %0d packets due", bad.tag(),
                              bad.cbs()));
  source.send(bad, 0, bad.cbs());
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  wait_done(job);
  check(bad.packets_sent == bad.cbs(), "packets of the bad descriptor not all taken");
  wait_cycles(20);
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entry after its last packet");
endtask

// A packet with a tag no job has is held, shown and discarded by command
task automatic test_unknown_tag();
  mz_job stray;
  mz_job job;
  bit [31:0] data;
  setup_queue(0);
  stray = load("top_small", 0);
  stray.packet_only = 1;
  stray.packet_tag = 8'hEE;
  stray.index = ++job_counter;
  host.write32(MZ_R_CMD, 1 << MZ_CMD_DISCARD);
  source.send(stray, 0, 1);
  poll(MZ_R_STATUS, 32'h0000_FF02, 32'h0000_EE02, 5000, data);
  check(stray.beats_sent == 0, "a beat of the held packet was taken");
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  wait_cycles(3000);
  check(!job.done, "job behind a held packet completed");
  host.write32(MZ_R_CMD, 1 << MZ_CMD_DISCARD);
  wait_done(job);
  check(stray.packets_sent == 1, "held packet not taken through its TLAST");
  expect_reg(MZ_R_STATUS, 32'h2, 0, "HELD after the discard");
  host.write32(MZ_R_CMD, 1 << MZ_CMD_DISCARD);
  job = load("top_qm2", 0);
  place(job, 0);
  run_job(job);
  wait_done(job);
endtask

// A second live job with the same tag is refused (code 9); software clears the
// drain entry it leaves before the first job's packets are sent
task automatic test_dup_tag();
  mz_job first;
  mz_job second;
  mz_job later;
  int index;
  bit [31:0] data;
  setup_queue(1);
  setup_queue(2);
  first = load("top_c2_bg2", 0);
  place(first, 1);
  host.submit(first);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h4, 32'h4, 5000, data);
  second = load("top_small", 0);
  place(second, 2);
  second.set_field(MZ_D_TAG, 8, first.tag());
  second.tag_in_use = 1;
  host.submit(second);
  wait_done(second);
  find_drain(first.tag(), second.cbs(), index);
  check(index >= 0, "no drain entry for the refused job");
  clear_drain_tag(first.tag());
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entry after DRAIN_CLEAR");
  source.send(first, 0, first.cbs());
  wait_done(first);
  later = load("top_small", 0);
  place(later, 2);
  later.set_field(MZ_D_TAG, 8, first.tag());
  run_job(later);
  wait_done(later);
endtask

// SLVERR on writes of one job's output data, then a job after it
task automatic slverr_write(string kind);
  mz_job job;
  mz_job after;
  bit [31:0] data;
  int q = kind == "cpl" ? 1 : 0;
  check_counters_at_end = 0;
  setup_queue(q);
  job = load(kind == "harq_wr" || kind == "harq_rd" ? "top_c2_bg2" : "top_c2_bg2_noisy", 0);
  if (kind == "harq_rd") retransmission("top_c2_bg2", q, 1, job);
  else place(job, q);
  case (kind)
    "data": begin
      ddr.inject(job.out_addr() + 64, 64, 1, -1, kind);
      job.data_wr_err = 1;
    end
    "cbs": begin
      ddr.inject(job.cbs_addr() + 16, 16, 1, -1, kind);
      job.data_wr_err = 1;
    end
    "cpl": begin
      ddr.inject(host.cq_base[q] + 64 * host.cq_head[q], 64, 1, -1, kind);
      job.outcome = OUTCOME_HALT;
      check_idle_at_end = 0;
    end
    "harq_wr": begin
      ddr.inject(job.harq_addr(), job.stride(), 1, -1, kind);
      job.harq_wr_err[0] = 1;
    end
    "harq_rd": begin
      ddr.inject(job.harq_addr() + job.stride(), job.stride(), 0, -1, kind);
      job.harq_rd_err[1] = 1;
    end
    default: fail({"unknown injection ", kind});
  endcase
  run_job(job);
  if (kind == "cpl") begin
    poll(host.qreg(q, MZ_RQ_STATUS), 32'hFF01, 32'h0201, 400000, data);
    expect_reg(host.qreg(q, MZ_RQ_CQ_TAIL), '1, 0, "CQ_TAIL after a failed record write");
    expect_reg(MZ_R_ERR, 32'hFF, 1 << q, "ERR queue-halted bits");
    wait_cycles(200);
    check(axil.irq[q] === 1'b1, "no interrupt for a halted queue");
    void'(host.expected[q].pop_front());
    host.compare_bytes({job.name, " transport block"}, job.out_addr(), job.exp_tb);
    host.compare_bytes({job.name, " CB status"}, job.cbs_addr(), job.exp_cbs);
    setup_queue(0);
  end else begin
    wait_done(job);
  end
  check(ddr.injection_hits(kind) > 0, $sformatf("injected %s error never hit", kind));
  host.read32(MZ_R_ERR, data);
  case (kind)
    "data", "cbs": check(data[10], "ERR[10] not set by a data or status write error");
    "harq_wr": check(data[9], "ERR[9] not set by a HARQ write error");
    "harq_rd": check(data[8], "ERR[8] not set by a HARQ read error");
    default: ;
  endcase
  host.read32(MZ_R_CNT_AXI_ERR, data);
  if (kind == "harq_rd")
    check(data >= ddr.rd_error_bursts, $sformatf("CNT_AXI_ERR %0d after %0d failed read bursts", data,
                                                 ddr.rd_error_bursts));
  else
    check(data == ddr.wr_error_bursts, $sformatf("CNT_AXI_ERR %0d after %0d failed write bursts",
                                                 data, ddr.wr_error_bursts));
  host.write32(MZ_R_ERR, 32'h700);
  expect_reg(MZ_R_ERR, 32'h700, 0, "ERR bits after a write of ones");
  after = load("top_small", 0);
  place(after, 0);
  run_job(after);
  wait_done(after);
endtask

// STOP with one job still needing packets, a packet in progress and a job decoding:
// the ingress closes at TLAST, the waiting job is aborted, IDLE follows, then reset
task automatic test_stop_idle();
  mz_job running;
  mz_job waiting;
  mz_job job;
  bit [31:0] data;
  int index;
  setup_queue(0);
  setup_queue(1);
  running = load("top_abort_c2", 0);
  place(running, 0);
  source.pause_job = running.index;
  source.pause_packet = 1;
  source.pause_beat = 10;
  run_job(running);
  waiting = load("top_c2_bg2", 0);
  place(waiting, 1);
  waiting.outcome = OUTCOME_ABORT;
  host.submit(waiting);
  while (!source.paused) @(posedge clk);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h4, 32'h4, 5000, data);
  host.write32(MZ_R_CTRL, 1 << MZ_CTRL_STOP);
  wait_cycles(50);
  expect_reg(MZ_R_STATUS, 32'h5, 0, "CLOSED or IDLE in the middle of a packet");
  source.release_pause();
  poll(MZ_R_STATUS, 32'h4, 32'h4, 5000, data);
  wait_done(waiting);
  wait_done(running);
  poll(MZ_R_STATUS, 32'h1, 32'h1, 20000, data);
  find_drain(waiting.tag(), waiting.cbs(), index);
  check(index >= 0, "no drain entry for the job aborted by STOP");
  check(ddr.outstanding() == 0, "IDLE with bursts outstanding");

  apply_reset(5);
  queues_used.delete();
  check_after_reset();
  expect_reg(MZ_R_STATUS, 32'h7, 32'h1, "STATUS after reset");
  setup_queue(0);
  job = load("top_small", 0);
  place(job, 0);
  run_job(job);
  wait_done(job);
endtask

// A job whose C failed its check drains its tag until cleared; the tag is refused
// (code 9) while the entry lives and accepted after DRAIN_CLEAR
task automatic test_drain_reuse();
  mz_job bad;
  mz_job refused;
  mz_job stray;
  mz_job job;
  int index;
  check_counters_at_end = 0;
  setup_queue(1);
  setup_queue(2);
  bad = load("top_small", 0);
  place(bad, 1);
  bad.set_field(MZ_D_TBS, 24, bad.tbs() + 8);
  host.submit(bad);
  wait_done(bad);
  check(bad.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_TBS, "TBS mismatch not refused with code 5");
  find_drain(bad.tag(), 16'hFFFF, index);
  check(index >= 0, "no drain entry with count 0xFFFF");
  stray = copy(bad, ".packet");
  stray.packet_only = 1;
  stray.packet_tag = bad.tag();
  source.send(stray, 0, 1);
  while (source.busy()) @(posedge clk);
  find_drain(bad.tag(), 16'hFFFF, index);
  check(index >= 0, "drain entry of count 0xFFFF gone after one packet");

  refused = load("top_small", 0);
  place(refused, 2);
  refused.set_field(MZ_D_TAG, 8, bad.tag());
  refused.tag_in_use = 1;
  host.submit(refused);
  wait_done(refused);
  check(refused.seen_cpl[MZ_C_DESC_ERR+:8] == MZ_DE_TAG, "reused tag not refused with code 9");

  clear_drain_tag(bad.tag());
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entries after DRAIN_CLEAR");
  job = load("top_small", 0);
  place(job, 2);
  job.set_field(MZ_D_TAG, 8, bad.tag());
  run_job(job);
  wait_done(job);
endtask

// Abort of queue 1 at ingress beat 100 of 264, mid-walk or mid-decode; queue 0's
// retransmission behind it is checked against the model, then queue 1 restarts
task automatic test_abort(string when);
  mz_job victim;
  mz_job retx;
  mz_job job;
  bit [31:0] data;
  setup_queue(0);
  setup_queue(1);
  retransmission("top_full_rv2", 0, 1, retx);
  victim = load(when == "ingress" ? "top_abort_c2" : "top_abort", 0);
  place(victim, 1);
  victim.outcome = OUTCOME_ABORT;
  if (when == "ingress") begin
    source.pause_job = victim.index;
    source.pause_packet = 0;
    source.pause_beat = 100;
  end
  run_job(victim);
  run_job(retx);
  case (when)
    "ingress": while (!source.paused) @(posedge clk);
    "walk": begin
      while (victim.packets_sent == 0) @(posedge clk);
      wait_cycles(40);
    end
    default: begin
      while (victim.packets_sent == 0) @(posedge clk);
      wait_cycles(1500);
    end
  endcase
  note($sformatf("abort of queue 1 %s", when));
  set_queue_enable(1, 1, 1);
  source.release_pause();
  wait_done(victim);
  wait_done(retx);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h2, 32'h2, 20000, data);
  wait_cycles(100);
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entries after the aborted job's packets");

  restart_queue(1);
  job = load("top_c2_bg2", 0);
  place(job, 1);
  run_job(job);
  wait_done(job);
  check_counters_at_end = 0;
endtask

// Queue-q CB status records first written in cycles from to to, both included
function automatic int status_writes_between(int q, longint unsigned from, longint unsigned to);
  int count = 0;
  foreach (host.jobs[j]) begin
    if (host.jobs[j].queue != q || host.jobs[j].packet_only) continue;
    for (int r = 0; r < host.jobs[j].cbs(); r++) begin
      longint unsigned granule = (host.jobs[j].cbs_addr() + 16 * r) >> 4;
      if (ddr.granule_written.exists(granule) && ddr.granule_written[granule] >= from &&
          ddr.granule_written[granule] <= to)
        count++;
    end
  end
  return count;
endfunction

// Queue 1 fills both engines and the pool until the ingress holds its next packet, then one
// queue-0 block arrives behind it and must take the next engine that frees. The first job runs 20
// iterations a block. The second job's packets follow the held one, and it runs 2, so that the
// test ends soon after the queue-0 record.
task automatic test_q0_preempt();
  mz_job loaded[2];
  mz_job packet_job[$];
  int packet_index[$];
  mz_job urgent;
  mz_job held_job;
  int held_packet;
  int held_at;
  int taken;
  longint unsigned held_from;
  longint unsigned first_beat;
  longint unsigned last_beat;
  longint unsigned record_cycle;
  longint unsigned freed_cycle;
  longint unsigned next_status;
  int during;
  int after_last;
  int waited;

  source.gap_pct = 0;
  source.packet_gap_max = 0;
  setup_queue(0);
  setup_queue(1);

  // Long queue-1 decodes, short ones behind them, a short queue-0 decode
  loaded[0] = load("top_tput", 0);
  loaded[1] = load("top_tput", 0);
  foreach (loaded[n]) begin
    place(loaded[n], 1);
    loaded[n].set_field(MZ_D_MAX_ITER, 8, n == 0 ? 20 : 2);
    host.submit(loaded[n]);
    for (int r = 0; r < loaded[n].cbs(); r++) begin
      packet_job.push_back(loaded[n]);
      packet_index.push_back(r);
    end
  end
  urgent = load("top_abort", 0);
  place(urgent, 0);
  urgent.set_field(MZ_D_MAX_ITER, 8, 2);
  host.submit(urgent);

  // Queue-1 packets one at a time until one is held
  taken = 0;
  held_job = null;
  held_at = packet_job.size();
  for (int p = 0; p < packet_job.size() && held_job == null; p++) begin
    mz_job job = packet_job[p];
    int r = packet_index[p];
    int beats_before = job.beats_sent;
    source.send(job, r, 1);
    held_from = cycle;
    waited = 0;
    while (job.packets_sent <= r && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (job.packets_sent <= r) begin
      held_job = job;
      held_packet = r;
      held_at = p;
      check(job.beats_sent == beats_before, $sformatf(
            "%0d beats of the held queue-1 packet taken before a buffer was free for it",
            job.beats_sent - beats_before));
    end else begin
      taken++;
    end

    // The second engine starts about 1000 cycles after the first, so that their
    // blocks end far apart and the engine kept for queue 0 is known
    if (p == 0) wait_cycles(1000);
  end
  if (held_job == null) begin
    fail($sformatf("the ingress took %0d full-size queue-1 blocks without holding one", taken));
    return;
  end
  check(taken >= NUM_ENGINES, $sformatf("queue-1 packet held after %0d blocks, fewer than the engines",
                                        taken));
  note($sformatf("queue-1 packet %0d of %s held after %0d blocks were taken", held_packet,
                 held_job.name, taken));

  // Queue-0 block behind the held packet, paused after its first beat
  source.pause_job = urgent.index;
  source.pause_packet = 0;
  source.pause_beat = 1;
  source.send(urgent, 0, 1);
  for (int p = held_at + 1; p < packet_job.size(); p++) source.send(packet_job[p], packet_index[p], 1);
  while (!source.paused) @(posedge clk);
  first_beat = urgent.first_beat_cycle;
  note($sformatf("queue-0 first beat %0d cycles after the held queue-1 packet was presented",
                 first_beat - held_from));

  // An engine frees during the queue-0 packet, and a ready queue-1 block could take it
  waited = 0;
  while (status_writes_between(1, first_beat, cycle) == 0 && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  check(status_writes_between(1, first_beat, cycle) != 0,
        "no queue-1 block completed while the queue-0 packet was paused");
  freed_cycle = cycle;
  wait_cycles(1000);
  source.release_pause();
  wait_done(urgent);

  // Order seen at the memory port
  last_beat = urgent.last_beat_cycle;
  record_cycle = ddr.granule_written[(host.cq_base[0] + 64 * urgent.sq_index) >> 4];
  during = status_writes_between(1, first_beat, record_cycle);
  after_last = status_writes_between(1, last_beat, record_cycle);
  wait_all();
  note_cb_statuses();

  // The long block on the other engine
  next_status = 0;
  for (int r = 0; r < loaded[0].cbs(); r++) begin
    longint unsigned written = ddr.granule_written[(loaded[0].cbs_addr() + 16 * r) >> 4];
    if (written > record_cycle && (next_status == 0 || written < next_status)) next_status = written;
  end
  $display("PREEMPT: queue-0 record %0d cycles after its last beat, %0d after its first",
           record_cycle - last_beat, record_cycle - first_beat);
  $display("PREEMPT: %0d queue-1 blocks completed between the queue-0 first beat and its record, %0d after its last beat (engine freed %0d cycles after the first beat)",
           during, after_last, freed_cycle - first_beat);
  $display("PREEMPT: the long queue-1 block on the other engine completed %0d cycles after the queue-0 record",
           next_status - record_cycle);
  check(during <= NUM_ENGINES, $sformatf(
        "%0d queue-1 blocks completed between the queue-0 first beat and its record, at most %0d were decoding",
        during, NUM_ENGINES));

  // The engine freed during the packet must still be idle at its last beat, so no queue-1 block
  // ends before the record. This holds only because the block on the other engine runs 20
  // iterations against 2; the margin is the last PREEMPT figure.
  check(after_last == 0, $sformatf(
        "%0d queue-1 blocks completed between the queue-0 last beat and its record: the engine freed during the packet was not kept",
        after_last));
endtask

// STOP in the middle of the second packet of a C = 4 job, with a job of another queue fetched
// and no packet sent: both complete as aborted with drain entries, IDLE follows, then reset
task automatic test_stop_pending();
  mz_job partial;
  mz_job unstarted;
  mz_job job;
  bit [31:0] data;
  int index;

  setup_queue(1);
  setup_queue(2);
  partial = load("top_tput", 0);
  place(partial, 1);
  partial.outcome = OUTCOME_ABORT;
  source.pause_job = partial.index;
  source.pause_packet = 1;
  source.pause_beat = 130;
  host.submit(partial);
  source.send(partial, 0, 2);
  unstarted = load("top_c3_bg1", 0);
  place(unstarted, 2);
  unstarted.outcome = OUTCOME_ABORT;
  host.submit(unstarted);
  poll(host.qreg(2, MZ_RQ_STATUS), 32'h4, 32'h4, 5000, data);
  while (!source.paused) @(posedge clk);

  // Stop mid-packet
  host.write32(MZ_R_CTRL, 1 << MZ_CTRL_STOP);
  wait_cycles(50);
  expect_reg(MZ_R_STATUS, 32'h5, 0, "CLOSED or IDLE in the middle of a packet");
  check(partial.packets_sent == 1, "second packet ended before the pause was released");
  source.release_pause();
  poll(MZ_R_STATUS, 32'h4, 32'h4, 5000, data);
  check(partial.packets_sent == 2, "ingress closed before the TLAST of the packet in progress");
  wait_done(unstarted);
  wait_done(partial);
  poll(MZ_R_STATUS, 32'h1, 32'h1, 20000, data);
  check(ddr.outstanding() == 0, $sformatf("IDLE with %0d bursts outstanding", ddr.outstanding()));
  expect_reg(MZ_R_STATUS, 32'h7, 32'h5, "STATUS at IDLE after STOP");
  find_drain(partial.tag(), 2, index);
  check(index >= 0, $sformatf("no drain entry for tag %0d with 2 packets due", partial.tag()));
  find_drain(unstarted.tag(), unstarted.cbs(), index);
  check(index >= 0, $sformatf("no drain entry for tag %0d with %0d packets due", unstarted.tag(),
                              unstarted.cbs()));

  // Reset with a packet waiting, posted after reset
  @(posedge clk);
  rst_n <= 1'b0;
  host.reset();
  wait_cycles(5);
  queues_used.delete();
  job = load("top_small", 0);
  place(job, 0);
  source.send(job, 0, job.packet_len.size());
  @(posedge clk);
  rst_n <= 1'b1;
  setup_queue(0);
  check(job.beats_sent == 0, "a beat was taken with no job posted");
  expect_reg(MZ_R_STATUS, 32'hFF06, {16'h0, 8'(job.tag()), 8'h02},
             "STATUS after reset with a packet of no job waiting");
  expect_reg(MZ_R_CTRL, 32'h1, 0, "CTRL.STOP after reset");
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, "drain entries after reset");
  host.submit(job);
  wait_done(job);
endtask

// PERFORMANCE

// Write beats at the port by area, each with its first and last beat cycle. Beats are given their
// address in AW order, as the memory model takes them.
string watch_name[$];
longint unsigned watch_lo[$];
longint unsigned watch_hi[$];
longint unsigned watch_first[$];
longint unsigned watch_last[$];
bit watch_started;

task automatic watch_writes();
  longint unsigned burst_addr[$];
  int burst_beats[$];
  longint unsigned beat_cycles[$];
  int beat = 0;
  forever begin
    @(posedge clk);
    if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
      burst_addr.push_back(axi.awaddr);
      burst_beats.push_back(int'(axi.awlen) + 1);
    end
    if (axi.wvalid === 1'b1 && axi.wready === 1'b1) beat_cycles.push_back(cycle);
    while (burst_addr.size() != 0 && beat_cycles.size() != 0) begin
      longint unsigned line = (burst_addr[0] >> 6) + beat;
      longint unsigned at = beat_cycles.pop_front();
      foreach (watch_lo[i]) begin
        if (64 * line < watch_hi[i] && 64 * line + 64 > watch_lo[i]) begin
          if (watch_first[i] == 0) watch_first[i] = at;
          watch_last[i] = at;
        end
      end
      beat++;
      if (beat == burst_beats[0]) begin
        beat = 0;
        void'(burst_addr.pop_front());
        void'(burst_beats.pop_front());
      end
    end
  end
endtask

task automatic watch_start();
  if (watch_started) return;
  watch_started = 1;
  fork
    watch_writes();
  join_none
endtask

function automatic int watch(string name, longint unsigned lo, longint unsigned bytes);
  watch_name.push_back(name);
  watch_lo.push_back(lo);
  watch_hi.push_back(lo + bytes);
  watch_first.push_back(0);
  watch_last.push_back(0);
  return watch_name.size() - 1;
endfunction

// SOFT_EN with a fresh soft-output area of G bytes
function automatic void soft_on(mz_job job);
  job.set_field(MZ_D_SOFT_EN, 1, 1);
  job.set_field(MZ_D_IN_ADDR, 64, alloc(job.g()));
endfunction

// Soft-output bytes the host has compared with the model so far
function automatic longint unsigned soft_bytes_compared();
  return host.bytes_compared.exists("soft output") ? host.bytes_compared["soft output"] : 0;
endfunction

// Hard bits, soft output, CB status and completion record of a submitted decode job, in that
// order from the index returned
function automatic int watch_job(mz_job job);
  int first = watch({job.name, " hard bits"}, job.out_addr(), job.tbs() / 8);
  void'(watch({job.name, " soft output"}, job.in_addr(), job.field(MZ_D_SOFT_EN, 1) ? job.g() : 0));
  void'(watch({job.name, " CB status"}, job.cbs_addr(), 16 * job.cbs()));
  void'(watch({job.name, " record"}, host.cq_base[job.queue] + 64 * job.sq_index, 64));
  return first;
endfunction

// Cycle of a watched write after a job's last LLR beat, or -1 when none was seen
function automatic longint after_beat(mz_job job, longint unsigned at);
  return at == 0 ? -1 : longint'(at) - longint'(job.last_beat_cycle);
endfunction

// Soft-output bytes compared since a mark must cover the G bytes of every soft job given
function automatic void require_soft_compared(string label, longint unsigned mark, mz_job jobs[$]);
  longint unsigned due = 0;
  foreach (jobs[n]) if (jobs[n].field(MZ_D_SOFT_EN, 1)) due += jobs[n].g();
  check(soft_bytes_compared() - mark >= due, $sformatf("%s: %0d soft-output bytes compared with the model, %0d written",
                                                       label, soft_bytes_compared() - mark, due));
endfunction

// Latency of a queue-0 job from its last LLR beat to its record's response, with the writes seen at
// the port. A soft job's record must follow its soft output.
function automatic longint unsigned latency_report(string label, mz_job job, int area);
  longint unsigned latency = ddr.last_b_cycle[0] - job.last_beat_cycle;
  check(job.done && ddr.last_b_addr[0] == host.cq_base[0] + 64 * job.sq_index,
        $sformatf("latency %s: last queue-0 response is not the completion record's", label));
  $display("PERF latency %s: %0d cycles from the last LLR beat to the completion record's response (target 6000): %s",
           label, latency, latency <= 6000 ? "met" : "MISSED");
  $display("PERF latency %s: after the last LLR beat, hard bits written at %0d to %0d, soft output at %0d to %0d, CB status at %0d, record at %0d",
           label, after_beat(job, watch_first[area]), after_beat(job, watch_last[area]),
           after_beat(job, watch_first[area+1]), after_beat(job, watch_last[area+1]),
           after_beat(job, watch_last[area+2]), after_beat(job, watch_last[area+3]));
  if (job.field(MZ_D_SOFT_EN, 1))
    check(watch_last[area+1] != 0 && watch_last[area+1] < watch_last[area+3],
          $sformatf("latency %s: no soft output written ahead of the record", label));
  check(latency <= 6000, $sformatf("latency %s: %0d cycles above the 6000-cycle target", label, latency));
  return latency;
endfunction

task automatic perf_latency_setup();
  ddr.fixed_latency = 1;
  source.gap_pct = 0;
  source.packet_gap_max = 0;
  setup_queue(0);
  watch_start();
endtask

// The latency case with SOFT_EN, whose record follows its last soft-output write
task automatic test_perf_latency_soft();
  mz_job job;
  int area;
  longint unsigned mark = soft_bytes_compared();
  perf_latency_setup();
  retransmission("top_latency", 0, 1, job);
  soft_on(job);
  run_job(job);
  area = watch_job(job);
  wait_done(job);
  wait_cycles(10);
  void'(latency_report("with soft output", job, area));
  require_soft_compared("latency with soft output", mark, '{job});
endtask

// The worst queue-0 case with soft output on: a queue-3 soft block with E = 32,768 (a second lap of
// the circular buffer) has its hard bits taken just ahead of the latency block's, so its walk and
// drain hold SOR when the queue-0 block's soft readout comes. Runs of each block alone give their
// times from the first LLR beat to the end of their hard bits, and the queue-0 packet is sent so
// that its hard bits follow the contender's by about soft_lead cycles. A run whose order came out wrong
// moves the queue-0 packet by the error and runs again. The same queue-0 job without SOFT_EN then
// meets the same contender.
int soft_lead = 24;  // cycles from the contender's last hard-bit beat to queue 0's first

// The queue-0 packet cannot enter before the contender's walk ends, so the contender decodes 11
// iterations to end its hard bits behind queue 0's.
function automatic mz_job soft_contender();
  mz_job contender = load("top_soft_long", 0);
  place(contender, 3);
  contender.set_field(MZ_D_MAX_ITER, 8, 11);
  soft_on(contender);
  return contender;
endfunction

task automatic soft_contention_run(bit soft_output, ref longint offset, output bit happened, output longint unsigned latency);
  mz_job contender;
  mz_job job;
  int contender_area;
  int area;
  longint gap;
  longint unsigned mark = soft_bytes_compared();
  contender = soft_contender();
  retransmission("top_latency", 0, 1, job);
  if (soft_output) soft_on(job);
  host.submit(contender);
  host.submit(job);
  contender_area = watch_job(contender);
  area = watch_job(job);
  wait_cycles(400);
  source.send(contender, 0, contender.packet_len.size());
  while (contender.first_beat_cycle == 0) @(posedge clk);
  while (cycle < contender.first_beat_cycle + offset) @(posedge clk);
  source.send(job, 0, job.packet_len.size());
  wait_done(contender);
  wait_done(job);
  wait_cycles(10);

  // Contender's hard bits just ahead, and its soft output still going when queue 0's hard bits end
  gap = longint'(watch_first[area]) - longint'(watch_last[contender_area]);
  happened = gap > 0 && gap <= 4 * soft_lead && watch_last[contender_area+1] > watch_last[area];
  $display("PERF latency %s behind a queue-3 soft block of E = 32768: contender's hard bits end %0d cycles before queue 0's begin, its soft output written from %0d to %0d cycles after queue 0's last LLR beat, queue 0's hard bits end at %0d: %s",
           soft_output ? "with soft output" : "without soft output", gap, after_beat(job, watch_first[contender_area+1]),
           after_beat(job, watch_last[contender_area+1]), after_beat(job, watch_last[area]),
           happened ? "case reached" : "case not reached");
  latency = latency_report(soft_output ? "with soft output behind a queue-3 soft block" :
                           "without soft output behind a queue-3 soft block", job, area);
  require_soft_compared("latency behind a queue-3 soft block", mark, '{contender, job});
  offset -= gap - soft_lead;
endtask

task automatic test_perf_latency_soft_dr18();
  mz_job job;
  mz_job contender;
  int area;
  longint unsigned queue0_hard;
  longint unsigned contender_hard;
  longint offset;
  longint unsigned latency;
  longint unsigned mark;
  bit happened;
  perf_latency_setup();
  setup_queue(3);

  // Each alone
  mark = soft_bytes_compared();
  retransmission("top_latency", 0, 1, job);
  soft_on(job);
  run_job(job);
  area = watch_job(job);
  wait_done(job);
  wait_cycles(10);
  void'(latency_report("with soft output", job, area));
  queue0_hard = watch_first[area] - job.first_beat_cycle;
  contender = soft_contender();
  run_job(contender);
  area = watch_job(contender);
  wait_done(contender);
  wait_cycles(10);
  contender_hard = watch_last[area] - contender.first_beat_cycle;
  require_soft_compared("queue 0 and the contender alone", mark, '{job, contender});
  note($sformatf("alone: queue-0 hard bits begin %0d and the contender's end %0d cycles after their first LLR beats",
                 queue0_hard, contender_hard));
  offset = longint'(contender_hard) + soft_lead - longint'(queue0_hard);
  check(offset >= contender.total_beats(), $sformatf(
        "the contender decodes too briefly to end behind the queue-0 packet (offset %0d)", offset));

  // Together, with soft output on queue 0 and then without
  for (int attempt = 0; attempt < 3; attempt++) begin
    soft_contention_run(1, offset, happened, latency);
    if (happened) break;
  end
  check(happened, "the queue-0 soft block never found the contender's hard bits just ahead");
  for (int attempt = 0; attempt < 3; attempt++) begin
    soft_contention_run(0, offset, happened, latency);
    if (happened) break;
  end
  check(happened, "the queue-0 block without soft output never found the contender's hard bits just ahead");
endtask

// BG1 Zc 384, every column sent, combining onto a stored buffer, 8 iterations,
// memory at 150 cycles: last LLR beat to the completion record's response
task automatic test_perf_latency();
  mz_job job;
  longint unsigned latency;
  perf_latency_setup();
  retransmission("top_latency", 0, 1, job);
  run_job(job);
  wait_done(job);
  latency = ddr.last_b_cycle[0] - job.last_beat_cycle;
  check(ddr.last_b_addr[0] == host.cq_base[0] + 64 * job.sq_index,
        "last queue-0 response is not the completion record's");
  $display("PERF latency: %0d cycles from the last LLR beat to the completion record's response (target 6000): %s",
           latency, latency <= 6000 ? "met" : "MISSED");
  $display("PERF latency: %0d cycles from the first to the last LLR beat", job.last_beat_cycle -
                                                                           job.first_beat_cycle);
  $display("PERF latency: HARQ prefetch from %0d, write-back from %0d to its last response at %0d cycles after the first LLR beat",
           ddr.first_ar_cycle[MZ_RID_HARQ] - job.first_beat_cycle,
           ddr.first_aw_cycle[MZ_WID_HARQ] - job.first_beat_cycle,
           ddr.last_b_cycle[MZ_WID_HARQ] - job.first_beat_cycle);
  check(latency <= 6000, $sformatf("latency %0d cycles above the 6000-cycle target", latency));
endtask

// Two engines, BG1 K = 8448, E = 16896, 6 iterations, no termination, combining on. A block
// counts when its CB status is written. Blocks end in pairs, one on each engine, so the rate is
// taken over an even number of blocks from the second block's status on, when both engines decode
// back to back, and once more over the last half of that span to show that it holds.
task automatic perf_throughput_phase(string label, bit retransmit, int jobs_count, bit soft_output = 0,
                                     string case_name = "top_tput", int queue = -1);
  mz_job jobs[$];
  longint unsigned mark;
  longint unsigned ends[$];
  longint unsigned start;
  longint unsigned finish;
  real whole;
  real half;
  int blocks;
  int first;
  int half_first;
  for (int n = 0; n < jobs_count; n++) begin
    mz_job job;
    int q = queue < 0 ? n % 2 : queue;
    if (retransmit) retransmission(case_name, q, 1, job);
    else begin
      job = load(case_name, 0);
      place(job, q);
    end
    if (soft_output) soft_on(job);
    jobs.push_back(job);
  end
  mark = soft_bytes_compared();
  foreach (jobs[n]) run_job(jobs[n]);
  foreach (jobs[n]) wait_done(jobs[n]);
  wait_cycles(10);
  require_soft_compared({"throughput ", label}, mark, jobs);

  // Block ends
  start = jobs[0].first_beat_cycle;
  finish = 0;
  foreach (jobs[n]) begin
    if (jobs[n].done_cycle > finish) finish = jobs[n].done_cycle;
    for (int r = 0; r < jobs[n].cbs(); r++) begin
      longint unsigned granule = (jobs[n].cbs_addr() + 16 * r) >> 4;
      if (ddr.granule_written.exists(granule)) ends.push_back(ddr.granule_written[granule]);
    end
  end
  blocks = ends.size();
  check(blocks >= 6, $sformatf("throughput %s: %0d block ends seen, 6 or more needed", label,
                               blocks));
  if (blocks < 6) return;
  ends.sort();
  first = 1 + (blocks % 2);
  half_first = blocks - 1 - 2 * ((blocks - first + 2) / 4);

  foreach (jobs[n])
    $display("PERF throughput %s: job %0d on queue %0d done %0d cycles after the first beat", label, n,
             jobs[n].queue, jobs[n].done_cycle - start);
  $display("PERF throughput %s: %0d code blocks in %0d cycles from the first beat to the last record: %s",
           label, blocks, finish - start, gbps(8424.0 * blocks, real'(finish - start)));
  whole = 0.384 * 8424.0 * (blocks - 1 - first) / real'(ends[blocks-1] - ends[first]);
  half = 0.384 * 8424.0 * (blocks - 1 - half_first) / real'(ends[blocks-1] - ends[half_first]);
  $display("PERF throughput %s: last %0d blocks, %s",
           label, blocks - 1 - half_first, gbps(8424.0 * (blocks - 1 - half_first),
                                                real'(ends[blocks-1] - ends[half_first])));
  $display("PERF throughput %s: steady, %0d blocks from the end of block %0d, %s (target 2.000 Gb/s): %s",
           label, blocks - 1 - first, first + 1, gbps(8424.0 * (blocks - 1 - first),
                                                      real'(ends[blocks-1] - ends[first])),
           whole >= 2.0 ? "met" : "MISSED");
  check(whole >= 2.0, $sformatf("throughput %s %0.3f Gb/s below the 2 Gb/s target", label, whole));
  check(half >= 0.97 * whole && half <= 1.03 * whole, $sformatf(
        "throughput %s not steady: %0.3f Gb/s over the last half, %0.3f over the span", label,
        half, whole));
endtask

// Two jobs a phase, eight blocks, of which the six after the second block's end are measured
task automatic test_perf_throughput(bit soft_output = 0);
  int jobs_count = 2;
  ddr.ar_ready_pct = 100;
  ddr.aw_ready_pct = 100;
  ddr.w_ready_pct = 100;
  ddr.r_valid_pct = 100;
  ddr.b_valid_pct = 100;
  source.gap_pct = 0;
  source.packet_gap_max = 0;
  void'($value$plusargs("JOBS=%d", jobs_count));
  setup_queue(0);
  setup_queue(1);
  perf_throughput_phase(soft_output ? "with soft output, rv 0" : "rv 0", 0, jobs_count, soft_output);
  perf_throughput_phase(soft_output ? "with soft output, rv 2 onto rv 0" : "rv 2 onto rv 0", 1, jobs_count, soft_output);
endtask

// DESCRIPTOR CHECKS

function automatic mz_job edit(mz_job job, int position, int width, longint unsigned value);
  job.set_field(position, width, value);
  return job;
endfunction

// A legal descriptor whose E no longer fits the vector's packets gets random LLRs of the
// new lengths, which the model decodes like any others
function automatic void fit_packets(mz_job job);
  int c = job.cbs();
  int ea_count = int'(job.field(MZ_D_EA_COUNT, 8));
  int ea = int'(job.field(MZ_D_EA, 16));
  int eb = int'(job.field(MZ_D_EB, 16));
  bit fits = job.packet_len.size() == c;
  for (int r = 0; r < c && fits; r++) fits = job.packet_len[r] == (r < ea_count ? ea : eb);
  if (fits) return;
  job.llr.delete();
  job.packet_len.delete();
  job.packet_start.delete();
  for (int r = 0; r < c; r++) begin
    int e = r < ea_count ? ea : eb;
    job.add_packet(e);
    for (int i = 0; i < e; i++) job.llr.push_back(8'($urandom()));
  end
endfunction

// Every buffer owns at least the 4 KB from its start, so any write seen there is the job's
function automatic void check_untouched(mz_job job);
  longint unsigned areas[3] = '{job.out_addr(), job.cbs_addr(), job.harq_addr()};
  foreach (areas[a]) begin
    for (longint unsigned g = areas[a] >> 4; g < (areas[a] + 4096) >> 4; g++) begin
      if (ddr.granule_written.exists(g)) begin
        fail($sformatf("%s: refused, yet byte %h was written", job.describe(), g << 4));
        break;
      end
    end
  end
endfunction

// A packet the block holds is discarded by command after the failure, so that later cases
// still run
task automatic wait_source(string what);
  bit [31:0] data;
  int waited = 0;
  while (source.busy() && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (!source.busy()) return;
  host.read32(MZ_R_STATUS, data);
  fail($sformatf("%s: packets not taken after %0d cycles, STATUS %h", what, waited, data));
  if (data[1]) host.write32(MZ_R_CMD, 1 << MZ_CMD_DISCARD);
  waited = 0;
  while (source.busy() && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (source.busy()) $fatal(1, "%s: packets still not taken after DISCARD", what);
endtask

// Posts a placed job and checks it against the code the specification gives it. A refused
// job's drain entry is emptied by its packets ("packets"), by DRAIN_CLEAR ("command"), kept
// ("keep"), or cleared without being checked ("unchecked").
task automatic desc_case(mz_job job, int code, string what, string drain = "packets");
  mz_job stray;
  int index;
  int count;
  job.name = {job.name, " (", what, ")"};
  if (code == 0) begin
    fit_packets(job);
    run_job(job);
  end else begin
    host.submit(job);
  end
  check(job.exp_desc_err == code, $sformatf("%s: the model gives code %0d, the specification %0d",
                                            job.describe(), job.exp_desc_err, code));
  wait_done(job);
  if (!job.done) return;
  check(job.seen_cpl[MZ_C_DESC_ERR+:8] == code, $sformatf(
        "%s: DESC_ERR %0d, expected %0d", job.describe(), job.seen_cpl[MZ_C_DESC_ERR+:8], code));
  if (code == 0) return;
  check(job.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_DESC_ERR, $sformatf(
        "%s: status %0d, expected 2", job.describe(), job.seen_cpl[MZ_C_STATUS+:8]));
  check_untouched(job);

  // Drain entry and the packets that empty it
  if (drain == "unchecked") begin
    clear_drain_tag(job.tag());
    return;
  end
  if (code == 1) begin
    check_held_without_entry(job);
    return;
  end
  count = code <= 5 ? 'hFFFF : job.cbs();
  find_drain(job.tag(), count, index);
  if (index < 0) begin
    int valid_count;
    bit [7:0] valid;
    bit [31:0] entries[8];
    string listing = "";
    read_drain(valid_count, valid, entries);
    for (int i = 0; i < 8; i++) if (valid[i]) listing = {listing, $sformatf(" %0d:%h", i, entries[i])};
    fail($sformatf("%s: no drain entry with count %0h, entries%s", job.describe(), count,
                   valid_count == 0 ? " none" : listing));
  end
  if (drain == "keep") return;
  if (drain == "command") begin
    clear_drain_tag(job.tag());
  end else if (count == 'hFFFF) begin
    stray = copy(job, " packet");
    stray.packet_only = 1;
    stray.packet_tag = job.tag();
    source.send(stray, 0, 1);
    wait_source(stray.name);
    check(stray.packets_sent == 1, $sformatf("%s: packet not dropped", job.describe()));
    find_drain(job.tag(), count, index);
    check(index >= 0, $sformatf("%s: drain entry of count 0xFFFF gone after a packet",
                                job.describe()));
    clear_drain_tag(job.tag());
  end else begin
    source.send(job, 0, job.cbs());
    wait_source(job.name);
    check(job.packets_sent == job.cbs(), $sformatf("%s: %0d of %0d packets dropped",
                                                   job.describe(), job.packets_sent, job.cbs()));
  end
  wait_cycles(20);
  expect_reg(MZ_R_DRAIN, 32'hFF, 0, {job.name, ": drain entries left"});
endtask

// A job refused with code 1 is no decode job, so it leaves no drain entry and a packet with its
// tag is held until DISCARD
task automatic check_held_without_entry(mz_job job);
  mz_job stray;
  int valid_count;
  bit [7:0] valid;
  bit [31:0] entries[8];
  bit [31:0] data;
  read_drain(valid_count, valid, entries);
  for (int i = 0; i < 8; i++)
    check(!(valid[i] && entries[i][7:0] == job.tag()), $sformatf(
          "%s: drain entry %0d left by a code-1 job", job.describe(), i));
  stray = copy(job, " packet");
  stray.packet_only = 1;
  stray.packet_tag = job.tag();
  source.send(stray, 0, 1);
  wait_cycles(200);
  host.read32(MZ_R_STATUS, data);
  check(data[1] && data[15:8] == job.tag(), $sformatf(
        "%s: packet not held, STATUS %h", job.describe(), data));
  host.write32(MZ_R_CMD, 1 << MZ_CMD_DISCARD);
  wait_source(stray.name);
  check(stray.packets_sent == 1, $sformatf("%s: held packet not taken by DISCARD", job.describe()));
endtask

task automatic post(mz_job job, int code, string what, string drain = "packets");
  place(job, 0);
  desc_case(job, code, what, drain);
endtask

// Each check of the descriptor table just inside and just outside its limit
task automatic test_desc_checks();
  mz_job job;
  mz_job live;
  mz_job bad;
  bit [31:0] data;
  setup_queue(0);
  setup_queue(1);
  setup_queue(2);

  // The NCB and E limits come first, because they alone fail two of the mutant rows, and a mutant
  // run ends at its first error

  // NCB (code 10), N = 50 ZC and K - 2 ZC = 320 for BG2, 66 ZC and 3520 for BG1
  post(edit(load("top_small", 0), MZ_D_NCB, 16, 2000), 0, "NCB N, BG2");
  post(edit(load("top_small", 0), MZ_D_NCB, 16, 2001), 10, "NCB N + 1, BG2");
  post(edit(load("top_small", 0), MZ_D_NCB, 16, 320), 0, "NCB K - 2 ZC, BG2");
  post(edit(load("top_small", 0), MZ_D_NCB, 16, 319), 10, "NCB K - 2 ZC - 1, BG2");
  post(edit(load("top_crc16_c1_bg1", 0), MZ_D_NCB, 16, 11616), 0, "NCB N, BG1");
  post(edit(load("top_crc16_c1_bg1", 0), MZ_D_NCB, 16, 11617), 10, "NCB N + 1, BG1");
  post(edit(load("top_crc16_c1_bg1", 0), MZ_D_NCB, 16, 3520), 0, "NCB K - 2 ZC, BG1");
  post(edit(load("top_crc16_c1_bg1", 0), MZ_D_NCB, 16, 3519), 10, "NCB K - 2 ZC - 1, BG1");

  // EA, EB AND EA_COUNT (code 6)
  post(edit(load("top_small", 0), MZ_D_EA, 16, 6), 0, "EA QM");
  post(edit(load("top_small", 0), MZ_D_EA, 16, 0), 6, "EA 0");
  post(edit(load("top_small", 0), MZ_D_EA, 16, 331), 6, "EA 331");
  job = edit(edit(load("top_small", 0), MZ_D_EA_COUNT, 8, 0), MZ_D_EB, 16, 6);
  post(job, 0, "EB QM, EA_COUNT 0");
  job = edit(edit(load("top_small", 0), MZ_D_EA_COUNT, 8, 0), MZ_D_EB, 16, 0);
  post(job, 6, "EB 0, EA_COUNT 0");
  post(edit(load("top_small", 0), MZ_D_EB, 16, 335), 6, "EB 335");
  post(edit(load("top_qm8", 0), MZ_D_EA, 16, 32768), 0, "EA 32768");
  post(edit(load("top_qm8", 0), MZ_D_EA, 16, 32776), 6, "EA 32768 + QM");
  job = edit(edit(load("top_qm8", 0), MZ_D_EA_COUNT, 8, 0), MZ_D_EB, 16, 32768);
  post(job, 0, "EB 32768, EA_COUNT 0");
  post(edit(load("top_qm8", 0), MZ_D_EB, 16, 32776), 6, "EB 32768 + QM");
  post(edit(load("top_small", 0), MZ_D_EA_COUNT, 8, 2), 6, "EA_COUNT C + 1, C 1");
  post(load("top_c2_bg2", 0), 0, "EA_COUNT C, C 2");
  post(edit(load("top_c2_bg2", 0), MZ_D_EA_COUNT, 8, 3), 6, "EA_COUNT C + 1, C 2");

  // OP (code 1)
  post(load("top_small", 0), 0, "OP 0");
  post(edit(load("top_small", 0), MZ_D_OP, 2, 2), 1, "OP 2");
  post(edit(load("top_small", 0), MZ_D_OP, 2, 3), 1, "OP 3");
  host.read32(MZ_R_CAPS, data);
  check(data[20], $sformatf("CAPS %h: encoder not present", data));
  desc_encode_jobs();

  // ZC (code 2)
  post(edit(load("top_small", 0), MZ_D_ZC, 9, 39), 2, "ZC 39");
  post(edit(load("top_small", 0), MZ_D_ZC, 9, 41), 2, "ZC 41");
  post(edit(load("top_small", 0), MZ_D_ZC, 9, 1), 2, "ZC 1");
  post(edit(load("top_small", 0), MZ_D_ZC, 9, 385), 2, "ZC 385");
  post(load("top_zc2_bg1", 0), 0, "ZC 2, BG1");
  post(load("top_crc16", 0), 0, "ZC 384, BG2");

  // K (code 3)
  post(edit(load("top_small", 0), MZ_D_K, 16, 440), 3, "K 11 ZC, BG2");
  post(edit(load("top_small", 0), MZ_D_K, 16, 360), 3, "K 9 ZC, BG2");
  post(edit(load("top_small", 0), MZ_D_BG, 1, 0), 3, "K 10 ZC, BG1");
  post(edit(load("top_zc2_bg1", 0), MZ_D_K, 16, 46), 3, "K 23 ZC, BG1");
  post(edit(load("top_zc2_bg1", 0), MZ_D_K, 16, 42), 3, "K 21 ZC, BG1");

  // KP AND F (code 4)
  post(edit(load("top_small", 0), MZ_D_F, 16, 95), 4, "F 95");
  post(edit(load("top_small", 0), MZ_D_F, 16, 97), 4, "F 97");
  job = edit(edit(load("top_small", 0), MZ_D_KP, 16, 401), MZ_D_F, 16, 0);
  post(job, 4, "KP K + 1");
  job = edit(edit(load("top_small", 0), MZ_D_KP, 16, 400), MZ_D_F, 16, 0);
  post(edit(job, MZ_D_TBS, 24, 384), 0, "KP K, F 0");

  // C, KP AND TBS (code 5)
  post(edit(load("top_small", 0), MZ_D_TBS, 24, 296), 5, "TBS 8 above");
  post(edit(load("top_small", 0), MZ_D_TBS, 24, 280), 5, "TBS 8 below");
  job = edit(edit(load("top_small", 0), MZ_D_KP, 16, 305), MZ_D_F, 16, 95);
  post(edit(job, MZ_D_TBS, 24, 289), 5, "TBS 289, KP 305");
  job = edit(edit(load("top_small", 0), MZ_D_KP, 16, 16), MZ_D_F, 16, 384);
  post(edit(job, MZ_D_TBS, 24, 0), 5, "TBS 0");
  post(edit(load("top_small", 0), MZ_D_C, 8, 0), 5, "C 0");
  job = edit(edit(load("top_c2_bg2", 0), MZ_D_KP, 16, 2540), MZ_D_F, 16, 20);
  post(edit(job, MZ_D_TBS, 24, 5008), 5, "KP - 24 = 2516");
  job = edit(edit(load("top_c2_bg2", 0), MZ_D_KP, 16, 2544), MZ_D_F, 16, 16);
  post(edit(job, MZ_D_TBS, 24, 5016), 0, "KP - 24 = 2520");
  job = edit(edit(load("top_crc16_c1_bg1", 0), MZ_D_KP, 16, 3856), MZ_D_F, 16, 16);
  post(edit(job, MZ_D_TBS, 24, 3832), 0, "TBS 3832 with CRC24");
  job = edit(edit(load("top_crc16_c1_bg1", 0), MZ_D_KP, 16, 3848), MZ_D_F, 16, 24);
  post(edit(job, MZ_D_TBS, 24, 3832), 5, "TBS 3832 with CRC16");

  // QM (code 7)
  post(load("top_qm1", 0), 0, "QM 1");
  post(load("top_qm2", 0), 0, "QM 2");
  post(load("top_qm4", 0), 0, "QM 4");
  post(load("top_qm6", 0), 0, "QM 6");
  post(load("top_qm8", 0), 0, "QM 8");
  post(edit(load("top_qm4", 0), MZ_D_QM, 4, 3), 7, "QM 3");
  post(edit(load("top_qm4", 0), MZ_D_QM, 4, 5), 7, "QM 5");
  post(edit(load("top_qm4", 0), MZ_D_QM, 4, 12), 7, "QM 12");
  post(edit(load("top_qm4", 0), MZ_D_QM, 4, 7), 6, "QM 7, E not a multiple");

  // ADDRESSES (code 8)
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_HARQ_ADDR, 64, job.harq_addr() + 1), 8, "HARQ_ADDR + 1");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_IN_ADDR, 64, 32), 8, "IN_ADDR 32");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_OUT_ADDR, 64, job.out_addr() + 8), 8, "OUT_ADDR + 8");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_CBS_ADDR, 64, job.cbs_addr() + 48), 8, "CBS_ADDR + 48");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_IN_ADDR, 64, 64), 0, "IN_ADDR 64");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_OUT_ADDR, 64, job.out_addr() + 64), 0, "OUT_ADDR + 64");

  // TAG OF A LIVE JOB (code 9)
  live = load("top_c2_bg2", 0);
  place(live, 1);
  host.submit(live);
  poll(host.qreg(1, MZ_RQ_STATUS), 32'h4, 32'h4, 5000, data);
  job = load("top_small", 0);
  place(job, 2);
  job.set_field(MZ_D_TAG, 8, live.tag());
  job.tag_in_use = 1;
  // A packet of this tag would go to the live job, so the entry is cleared by command
  desc_case(job, 9, "tag of a live job", "command");
  job = load("top_small", 0);
  place(job, 2);
  desc_case(edit(job, MZ_D_TAG, 8, live.tag() + 1), 0, "tag next to a live job's");
  source.send(live, 0, live.cbs());
  wait_done(live);
  job = load("top_small", 0);
  place(job, 2);
  desc_case(edit(job, MZ_D_TAG, 8, live.tag()), 0, "tag of a completed job");

  // TAG OF A DRAIN ENTRY (code 9)
  bad = load("top_small", 0);
  post(edit(bad, MZ_D_TBS, 24, 296), 5, "TBS 8 above, entry kept", "keep");
  job = load("top_small", 0);
  place(job, 0);
  job.set_field(MZ_D_TAG, 8, bad.tag());
  job.tag_in_use = 1;
  desc_case(job, 9, "tag of a drain entry", "command");
  job = load("top_small", 0);
  place(job, 0);
  desc_case(edit(job, MZ_D_TAG, 8, bad.tag()), 0, "tag after DRAIN_CLEAR");

  // MAX_ITER AND ED_LIMIT (code 11)
  post(edit(load("top_small", 0), MZ_D_MAX_ITER, 8, 0), 11, "MAX_ITER 0");
  post(edit(load("top_small", 0), MZ_D_MAX_ITER, 8, 1), 0, "MAX_ITER 1");
  post(edit(load("top_small", 0), MZ_D_MAX_ITER, 8, 255), 0, "MAX_ITER 255");
  job = edit(edit(load("top_small", 0), MZ_D_ED_EN, 1, 1), MZ_D_ED_LIMIT, 8, 0);
  post(job, 11, "ED_EN, ED_LIMIT 0");
  post(edit(load("top_small", 0), MZ_D_ED_LIMIT, 8, 0), 0, "ED_LIMIT 0 without ED_EN");

  // FIRST FAILING CHECK
  post(edit(edit(load("top_small", 0), MZ_D_ZC, 9, 41), MZ_D_QM, 4, 3), 2, "ZC 41 and QM 3");
  post(edit(edit(load("top_small", 0), MZ_D_QM, 4, 3), MZ_D_MAX_ITER, 8, 0), 7, "QM 3 and MAX_ITER 0");
  post(edit(edit(load("top_small", 0), MZ_D_NCB, 16, 2001), MZ_D_MAX_ITER, 8, 0), 10,
       "NCB N + 1 and MAX_ITER 0");
endtask

// The smallest legal transport block, TBS 8 with K' = 24, run end to end
task automatic test_desc_tiny_tbs();
  mz_job job;
  setup_queue(0);
  job = edit(edit(load("top_small", 0), MZ_D_KP, 16, 24), MZ_D_F, 16, 376);
  post(edit(job, MZ_D_TBS, 24, 8), 0, "TBS 8");
endtask

// The smallest legal early-decision limit, run end to end
task automatic test_desc_ed_limit();
  mz_job job;
  setup_queue(0);
  job = edit(edit(load("top_small", 0), MZ_D_ED_EN, 1, 1), MZ_D_ED_LIMIT, 8, 1);
  post(job, 0, "ED_EN, ED_LIMIT 1");
endtask

// READ CHANNEL AT ITS LIMIT

// Long read latency with full-size HARQ prefetches on queues 1 and 2, while bursts of
// descriptors are posted on the other six queues within a few cycles of each other
task automatic test_read_stall();
  string names[4] = '{"top_small", "top_qm2", "top_qm4", "top_c2_bg2"};
  int burst_queues[6] = '{0, 3, 4, 5, 6, 7};
  int harq_queues[2] = '{1, 2};
  int rounds = 1;
  int per_burst = 4;
  bit watching;
  int reads_out;
  int max_seen;
  longint unsigned full_cycles;
  longint unsigned full_with_fetch_due;
  longint unsigned longest_full;
  longint unsigned full_run;
  longint unsigned desc_ar_stalls;
  longint unsigned any_ar_stalls;
  int desc_bursts;
  int desc_beats;
  int fetches_waited;
  longint unsigned wait_sum;
  longint unsigned wait_max;
  int desc_in_flight[8];
  longint unsigned desc_done_at[8];
  longint unsigned due_at[8][16];
  int posted[8];
  int fetched[8];
  int r_queue[$];  // queue of each ID-0 burst still due its last beat
  int id_out[16];
  int id_max[16];

  void'($value$plusargs("ROUNDS=%d", rounds));
  ddr.rd_lat_min = 800;
  ddr.rd_lat_max = 2000;
  void'($value$plusargs("RD_LAT_MIN=%d", ddr.rd_lat_min));
  void'($value$plusargs("RD_LAT_MAX=%d", ddr.rd_lat_max));
  foreach (id_out[i]) begin
    id_out[i] = 0;
    id_max[i] = 0;
  end
  foreach (desc_in_flight[q]) begin
    desc_in_flight[q] = 0;
    desc_done_at[q] = 0;
    posted[q] = 0;
    fetched[q] = 0;
  end
  for (int q = 0; q < 8; q++) setup_queue(q, 16, 16);

  // Port monitor
  watching = 1;
  reads_out = 0;
  max_seen = 0;
  full_cycles = 0;
  full_with_fetch_due = 0;
  longest_full = 0;
  full_run = 0;
  desc_ar_stalls = 0;
  any_ar_stalls = 0;
  desc_bursts = 0;
  desc_beats = 0;
  fetches_waited = 0;
  wait_sum = 0;
  wait_max = 0;
  fork
    while (watching) begin
      bit fetch_due = 0;
      @(posedge clk);
      if (axi.arvalid === 1'b1 && axi.arready !== 1'b1) begin
        any_ar_stalls++;
        if (axi.arid == MZ_RID_DESC) desc_ar_stalls++;
      end
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        reads_out++;
        id_out[axi.arid]++;
        if (id_out[axi.arid] > id_max[axi.arid]) id_max[axi.arid] = id_out[axi.arid];
        if (axi.arid == MZ_RID_DESC) begin
          int q = -1;
          for (int i = 0; i < 8; i++)
          if (host.sq_size[i] != 0 && axi.araddr >= host.sq_base[i] &&
              axi.araddr < host.sq_base[i] + 64 * host.sq_size[i])
            q = i;
          check(q >= 0, $sformatf("descriptor fetch at %h outside every ring", axi.araddr));
          if (q >= 0) begin
            int entry = int'((axi.araddr - host.sq_base[q]) / 64);
            bit behind = 0;
            longint unsigned waited = cycle - due_at[q][entry];
            check(entry == fetched[q], $sformatf("queue %0d: entry %0d fetched, %0d expected", q,
                                                 entry, fetched[q]));
            for (int other = 0; other < 8; other++)
            if (other != q && (desc_in_flight[other] != 0 || desc_done_at[other] > due_at[q][entry]))
              behind = 1;
            if (behind) fetches_waited++;
            wait_sum += waited;
            if (waited > wait_max) wait_max = waited;
            fetched[q] = (entry + axi.arlen + 1) % host.sq_size[q];
            desc_in_flight[q]++;
            desc_bursts++;
            desc_beats += axi.arlen + 1;
            r_queue.push_back(q);
          end
        end
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1) begin
        reads_out--;
        id_out[axi.rid]--;
        if (axi.rid == MZ_RID_DESC && r_queue.size() != 0) begin
          int q = r_queue.pop_front();
          desc_in_flight[q]--;
          desc_done_at[q] = cycle;
        end
      end
      if (reads_out > max_seen) max_seen = reads_out;
      foreach (posted[q]) if (posted[q] != fetched[q]) fetch_due = 1;
      if (reads_out == MZ_MAX_RD_OUTSTANDING) begin
        full_cycles++;
        full_run++;
        if (full_run > longest_full) longest_full = full_run;
        if (fetch_due) full_with_fetch_due++;
      end else begin
        full_run = 0;
      end
    end
  join_none

  for (int round = 0; round < rounds; round++) begin
    mz_job retx[$];
    mz_job burst[6][$];
    int waited;

    // Full-size stored buffers: four blocks of Ncb 25344 and one of the same size
    foreach (harq_queues[h]) begin
      int q = harq_queues[h];
      for (int n = 0; n < 2; n++) begin
        mz_job job;
        retransmission(h == 0 ? "top_tput" : "top_latency", q, 1, job);
        host.submit(job, 0);
        retx.push_back(job);
      end
    end
    foreach (retx[n]) due_at[retx[n].queue][retx[n].sq_index] = cycle;
    foreach (harq_queues[h]) begin
      posted[harq_queues[h]] = host.sq_tail[harq_queues[h]];
      host.doorbell(harq_queues[h]);
    end
    foreach (retx[n]) source.send(retx[n], 0, retx[n].packet_len.size());

    // Descriptors go up while the prefetch holds the read channel
    waited = 0;
    while (id_out[MZ_RID_HARQ] < 4 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    note($sformatf("round %0d: %0d reads outstanding when the descriptors are posted", round,
                   reads_out));
    foreach (burst_queues[b]) begin
      for (int n = 0; n < per_burst; n++) begin
        mz_job job = load(names[$urandom_range(3, 0)], 0);
        place(job, burst_queues[b]);
        host.submit(job, 0);
        burst[b].push_back(job);
      end
    end
    foreach (burst_queues[b]) begin
      int q = burst_queues[b];
      for (int n = 0; n < burst[b].size(); n++) due_at[q][burst[b][n].sq_index] = cycle;
      posted[q] = host.sq_tail[q];
      host.doorbell(q);
    end
    for (int n = 0; n < per_burst; n++)
    for (int b = 0; b < 6; b++) source.send(burst[b][n], 0, burst[b][n].packet_len.size());
    wait_all();
  end
  watching = 0;

  $display("READ STALL: %0d cycles at %0d outstanding read bursts, longest run %0d, %0d of them with a descriptor due",
           full_cycles, MZ_MAX_RD_OUTSTANDING, longest_full, full_with_fetch_due);
  $display("READ STALL: %0d descriptor bursts of %0d beats, %0d fetched after another queue's fetch was pending, wait from doorbell mean %0d and max %0d cycles",
           desc_bursts, desc_beats, fetches_waited, desc_bursts == 0 ? 0 : wait_sum / desc_bursts,
           wait_max);
  $display("READ STALL: at most %0d reads outstanding, %0d of descriptor fetches, %0d of HARQ prefetch",
           max_seen, id_max[MZ_RID_DESC], id_max[MZ_RID_HARQ]);
  $display("READ STALL: ARVALID held against ARREADY low for %0d cycles, %0d of them on descriptor fetches",
           any_ar_stalls, desc_ar_stalls);
  check(max_seen == ddr.max_reads_out, $sformatf(
        "%0d reads outstanding at most at the ports, %0d in the memory model", max_seen,
        ddr.max_reads_out));
  // The specification bounds reads at 32 outstanding and promises no more, and the prefetch FIFO
  // keeps the HARQ reads lower, so the depth reached is reported rather than required
  $display("READ STALL: %0d cycles at %0d outstanding reads, at most %0d", full_cycles,
           MZ_MAX_RD_OUTSTANDING, max_seen);
  check(fetches_waited > 0, "no descriptor fetch waited behind another queue's");
endtask

task automatic run_test(string name);
  case (name)
    "loopback": test_loopback();
    "model_vectors": test_model_vectors();
    "registers": test_registers();
    "single_cb": test_single_cb();
    "multi_cb": test_multi_cb();
    "qm_all": test_qm_all();
    "unaligned_cb": test_unaligned_cb();
    "rv_all": test_rv_all();
    "lbrm_rv3": test_lbrm_rv3();
    "zc2_filler": test_zc2_filler();
    "repetition": test_repetition();
    "harq_new_data": test_harq_new_data();
    "crc_types": test_crc_types();
    "mixed_queues": test_mixed_queues();
    "cq_full": test_cq_full();
    "random_mix": test_random_mix();
    "reset_mid": test_reset_mid();
    "bad_desc_drain": test_bad_desc_drain();
    "unknown_tag": test_unknown_tag();
    "dup_tag": test_dup_tag();
    "slverr_data": slverr_write("data");
    "slverr_cbs": slverr_write("cbs");
    "slverr_cpl": slverr_write("cpl");
    "slverr_harq_wr": slverr_write("harq_wr");
    "slverr_harq_rd": slverr_write("harq_rd");
    "stop_idle": test_stop_idle();
    "drain_reuse": test_drain_reuse();
    "desc_checks": test_desc_checks();
    "desc_tiny_tbs": test_desc_tiny_tbs();
    "desc_ed_limit": test_desc_ed_limit();
    "abort_ingress": test_abort("ingress");
    "abort_walk": test_abort("walk");
    "abort_decode": test_abort("decode");
    "q0_preempt": test_q0_preempt();
    "stop_pending": test_stop_pending();
    "perf_latency": test_perf_latency();
    "perf_throughput": test_perf_throughput();
    "perf_throughput_soft": test_perf_throughput(1);
    "perf_latency_soft": test_perf_latency_soft();
    "perf_latency_soft_dr18": test_perf_latency_soft_dr18();
    "read_stall": test_read_stall();
    default: begin
      bit found = 0;
      run_test_ed(name, found);
      if (!found) run_test_dl(name, found);
      if (!found) run_test_cbg_dl(name, found);
      if (!found) run_test_gaps(name, found);
      if (!found) run_test_cover(name, found);
      if (!found) run_test_closure(name, found);
      if (!found) run_test_corners(name, found);
      if (!found) run_test_soft(name, found);
      if (!found) run_test_cbg(name, found);
      if (!found) run_test_cbg2(name, found);
      if (!found) run_test_worst(name, found);
      if (!found) run_test_errs(name, found);
      if (!found) run_test_faults(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
endtask
