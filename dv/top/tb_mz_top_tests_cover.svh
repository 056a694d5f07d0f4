// Top-level tests for cover points that the other tests leave unhit

`ifndef MZ_LOOPBACK

// A descriptor read error gives a status-5 record and halts the queue with code 1. A job posted
// behind it waits until software restarts the queue past the failed entry, and then decodes.
task automatic test_fetch_err();
  mz_job earlier;
  mz_job refused;
  mz_job later;
  bit [31:0] data;
  int q = 2;
  int slot;
  setup_queue(q, 8, 8);
  earlier = load("top_small", 0);
  place(earlier, q);
  run_job(earlier);
  wait_done(earlier);

  // Failed entry
  refused = load("top_small", 0);
  place(refused, q);
  slot = host.cq_head[q];
  ddr.inject(host.sq_base[q] + 64 * host.sq_tail[q], 64, 0, 1, "descriptor");
  host.submit(refused);
  refused.exp_cpl = host.short_record(refused, MZ_ST_FETCH_ERR);
  refused.cpl_mask = '1;
  refused.exp_num_cbs = 0;
  refused.exp_tb.delete();
  refused.exp_cbs.delete();
  refused.exp_harq.delete();
  poll(host.qreg(q, MZ_RQ_STATUS), 32'hFF01, 32'h0101, 20000, data);
  poll(host.qreg(q, MZ_RQ_CQ_TAIL), '1, (slot + 1) % host.cq_size[q], 20000, data);

  // The host stops serving a queue that it finds halted with no record waiting, and the halt
  // can show before the record's tail moves
  host.service_on[q] = 1;
  wait_done(refused);
  check(ddr.injection_hits("descriptor") == 1,
        $sformatf("descriptor read error hit %0d times", ddr.injection_hits("descriptor")));
  expect_reg(MZ_R_ERR, 32'hFF, 1 << q, "ERR queue-halted bits after a descriptor read error");

  // Nothing is fetched while halted
  later = load("top_c2_bg2", 0);
  place(later, q);
  host.submit(later);
  wait_cycles(4000);
  check(!later.done, "a job of a halted queue completed");
  expect_reg(host.qreg(q, MZ_RQ_STATUS), 32'hFF01, 32'h0101, "Q_STATUS of the halted queue");

  // Restart past the failed entry
  set_queue_enable(q, 0, 0);
  host.qwrite(q, MZ_RQ_SQ_HEAD, later.sq_index);
  set_queue_enable(q, 1, 0);
  expect_reg(host.qreg(q, MZ_RQ_STATUS), 32'hFF01, 0, "Q_STATUS after the restart");
  expect_reg(MZ_R_ERR, 32'hFF, 0, "ERR queue-halted bits after the restart");
  wait_cycles(32);
  check(axil.irq[q] === 1'b0, "interrupt still high after the restart with no record waiting");
  host.service_on[q] = 1;
  source.send(later, 0, later.packet_len.size());
  wait_done(later);
endtask

// Slow memory responses with decode and encode jobs on every queue, so that reads and writes pile
// up against their outstanding limits. The bound checker holds the limits, and the jobs are
// checked against the model. The depths reached are reported, because the specification gives
// only the limits.
task automatic test_outstanding_limits();
  int queues = 8;
  void'($value$plusargs("QUEUES=%d", queues));
  ddr.rd_lat_min = 1500;
  ddr.rd_lat_max = 2500;
  ddr.wr_lat_min = 2500;
  ddr.wr_lat_max = 3500;
  void'($value$plusargs("RD_LAT_MIN=%d", ddr.rd_lat_min));
  void'($value$plusargs("RD_LAT_MAX=%d", ddr.rd_lat_max));
  void'($value$plusargs("WR_LAT_MIN=%d", ddr.wr_lat_min));
  void'($value$plusargs("WR_LAT_MAX=%d", ddr.wr_lat_max));
  dl_start();
  for (int q = 0; q < queues; q++) setup_queue(q, 8, 8);
  for (int q = 0; q < queues; q++) begin
    mz_job job;
    retransmission("top_c2_bg2", q, 1, job);
    run_job(job);
    run_encode(encode_job($sformatf("wide %0d", q), 1, 8424, 2, 25344, q % 4), q);
  end
  wait_all();
  dl_finish();
  $display("OUTSTANDING: at most %0d reads and %0d writes, limits %0d and %0d", ddr.max_reads_out,
           ddr.max_writes_out, MZ_MAX_RD_OUTSTANDING, MZ_MAX_WR_OUTSTANDING);
endtask

// HARQ retransmissions on every queue with slow write responses only, so that the write-back's
// requests are held at the outstanding-write limit while its combined beats keep coming. The HARQ
// areas are checked against the model, and the limit must be reached for the case to count.
task automatic test_harq_slow_writes();
  ddr.wr_lat_min = 2500;
  ddr.wr_lat_max = 3500;
  for (int q = 0; q < 8; q++) setup_queue(q, 8, 8);
  for (int q = 0; q < 8; q++) begin
    mz_job job;
    retransmission("top_c2_bg2", q, 1, job);
    run_job(job);
  end
  wait_all();
  check(ddr.max_writes_out == MZ_MAX_WR_OUTSTANDING,
        $sformatf("at most %0d writes outstanding, the limit %0d not reached", ddr.max_writes_out,
                  MZ_MAX_WR_OUTSTANDING));
endtask

`endif

task automatic run_test_cover(string name, output bit found);
  found = 1;
  case (name)
`ifndef MZ_LOOPBACK
    "fetch_err": test_fetch_err();
    "outstanding_limits": test_outstanding_limits();
    "harq_slow_writes": test_harq_slow_writes();
`endif
    default: found = 0;
  endcase
endtask
