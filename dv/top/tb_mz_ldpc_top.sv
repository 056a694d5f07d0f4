`timescale 1ns / 1ps

module tb_mz_ldpc_top;

  import mz_top_pkg::*;

  parameter int NUM_ENGINES = 2;
  parameter int LANES = 384;
  parameter int LLR_W = 8;
  parameter int HARQ_W = 8;
  parameter int JOBS_PER_QUEUE = 4;

  localparam real HALF_PERIOD = 1.302;  // 384 MHz
  localparam int STALL_CYCLES = 100_000;  // no memory, stream or record traffic: a hang

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls before the first clock edge so that the block starts in reset
  initial #(HALF_PERIOD / 2) rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(negedge clk) cycle++;

  mz_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  mz_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  mz_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // DESIGN
`ifdef MZ_LOOPBACK
  mz_top_loopback #(
`else
  mz_ldpc_top #(
`endif
      .NUM_ENGINES   (NUM_ENGINES),
      .LANES         (LANES),
      .LLR_W         (LLR_W),
      .HARQ_W        (HARQ_W),
      .JOBS_PER_QUEUE(JOBS_PER_QUEUE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(axis.tvalid),
      .s_axis_llr_tready(axis.tready),
      .s_axis_llr_tdata (axis.tdata),
      .s_axis_llr_tuser (axis.tuser),
      .s_axis_llr_tlast (axis.tlast),
      .m_axi_awvalid    (axi.awvalid),
      .m_axi_awready    (axi.awready),
      .m_axi_awid       (axi.awid),
      .m_axi_awaddr     (axi.awaddr),
      .m_axi_awlen      (axi.awlen),
      .m_axi_awsize     (axi.awsize),
      .m_axi_awburst    (axi.awburst),
      .m_axi_awcache    (axi.awcache),
      .m_axi_awprot     (axi.awprot),
      .m_axi_wvalid     (axi.wvalid),
      .m_axi_wready     (axi.wready),
      .m_axi_wdata      (axi.wdata),
      .m_axi_wstrb      (axi.wstrb),
      .m_axi_wlast      (axi.wlast),
      .m_axi_bvalid     (axi.bvalid),
      .m_axi_bready     (axi.bready),
      .m_axi_bid        (axi.bid),
      .m_axi_bresp      (axi.bresp),
      .m_axi_arvalid    (axi.arvalid),
      .m_axi_arready    (axi.arready),
      .m_axi_arid       (axi.arid),
      .m_axi_araddr     (axi.araddr),
      .m_axi_arlen      (axi.arlen),
      .m_axi_arsize     (axi.arsize),
      .m_axi_arburst    (axi.arburst),
      .m_axi_arcache    (axi.arcache),
      .m_axi_arprot     (axi.arprot),
      .m_axi_rvalid     (axi.rvalid),
      .m_axi_rready     (axi.rready),
      .m_axi_rid        (axi.rid),
      .m_axi_rdata      (axi.rdata),
      .m_axi_rresp      (axi.rresp),
      .m_axi_rlast      (axi.rlast),
      .s_axil_awvalid   (axil.awvalid),
      .s_axil_awready   (axil.awready),
      .s_axil_awaddr    (axil.awaddr),
      .s_axil_awprot    (axil.awprot),
      .s_axil_wvalid    (axil.wvalid),
      .s_axil_wready    (axil.wready),
      .s_axil_wdata     (axil.wdata),
      .s_axil_wstrb     (axil.wstrb),
      .s_axil_bvalid    (axil.bvalid),
      .s_axil_bready    (axil.bready),
      .s_axil_bresp     (axil.bresp),
      .s_axil_arvalid   (axil.arvalid),
      .s_axil_arready   (axil.arready),
      .s_axil_araddr    (axil.araddr),
      .s_axil_arprot    (axil.arprot),
      .s_axil_rvalid    (axil.rvalid),
      .s_axil_rready    (axil.rready),
      .s_axil_rdata     (axil.rdata),
      .s_axil_rresp     (axil.rresp),
      .irq              (axil.irq)
  );

  // MODELS
  mz_ddr ddr;
  mz_demapper source;
  mz_host host;

  string test_name;
  string vector_dir;
  longint unsigned watchdog_cycles;
  longint unsigned next_buffer;
  int next_tag;
  bit check_idle_at_end;
  bit check_counters_at_end;
  int queues_used[$];
  int job_counter;  // unique job index for the demapper's pause

  longint unsigned stream_beats;
  always @(posedge clk) if (axis.tvalid && axis.tready) stream_beats++;

`ifndef MZ_LOOPBACK
  // Iteration starts are not brought out of the engines at the top
  logic [NUM_ENGINES-1:0] engine_iter_start;
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_probe
    assign engine_iter_start[e] = u_dut.g_engine[e].u_engine.mz_eng_iter_start_o;
  end
`endif

`ifndef MZ_LOOPBACK
`ifndef MZ_GLS
  // Re-enables of each engine's checker, kept apart for the writes made before its fallback. The
  // checker adds a write's lane counts two cycles after the write, so the fallback flag is delayed
  // to match.
  int unsigned engine_pass_reenables[NUM_ENGINES];
  int unsigned engine_reenables[NUM_ENGINES];
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_ed_probe
    logic [1:0] fallback_delay;
    assign engine_reenables[e] = u_dut.g_engine[e].u_engine.u_dct.u_dct_checker.ed_reenable_events;
    always @(posedge clk) begin
      fallback_delay <= {fallback_delay[0], u_dut.g_engine[e].u_engine.u_dct.u_dct_checker.fallback === 1'b1};
      if (u_dut.g_engine[e].u_engine.u_dct.u_dct_checker.count_valid_q[2] === 1'b1 && !fallback_delay[1])
        engine_pass_reenables[e] += u_dut.g_engine[e].u_engine.u_dct.u_dct_checker.reenable_count;
    end
  end
`endif
`endif

  // ASSERTION FAILURES
  // The gate-level and loopback builds bind no unit checkers. The top checker reports through fail(),
  // so its failures are already in error_count.
  function automatic int unsigned assertion_fails();
    int unsigned total = 0;
`ifndef MZ_LOOPBACK
`ifndef MZ_GLS
    total = mz_check_pkg::failures;
`endif
`endif
    return total;
  endfunction

  // HELPERS AND TESTS
  // Every helper and test is a method of this class, so that Verilator builds each as a function
  // of its own. As module tasks they were inlined at every call, into one function too large to
  // compile in reasonable time and memory.
  class mz_top_tests;

  // BUFFERS AND JOBS
  // Buffers start at a random 64-byte offset inside a page so that bursts split at 4 KB.
  function automatic longint unsigned alloc(longint unsigned bytes);
    longint unsigned addr = next_buffer + 64 * $urandom_range(63, 0);
    next_buffer = ((addr + bytes + 4095) >> 12 << 12) + 4096;
    return addr;
  endfunction

  function automatic mz_job load(string case_name, int t);
    mz_job job = new();
    string folder = $sformatf("%s/%s/tx%0d", vector_dir, case_name, t);
    int fd;
    logic [511:0] beat;
    logic [511:0] beats[$];
    int ea;
    int eb;
    int ea_count;
    int c;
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
    c = job.cbs();
    ea = int'(job.field(MZ_D_EA, 16));
    eb = int'(job.field(MZ_D_EB, 16));
    ea_count = int'(job.field(MZ_D_EA_COUNT, 8));
    begin
      int next_beat = 0;
      for (int r = 0; r < c; r++) begin
        int e = r < ea_count ? ea : eb;
        job.add_packet(e);
        for (int i = 0; i < e; i++) job.llr.push_back(beats[next_beat+i/64][8*(i%64)+:8]);
        next_beat += (e + 63) / 64;
      end
      if (next_beat != beats.size())
        $fatal(1, "%s: %0d beats in llr.hex, %0d expected", folder, beats.size(), next_beat);
    end
    return job;
  endfunction

  function automatic mz_job copy(mz_job from, string suffix);
    mz_job job = new();
    job.name = {from.name, suffix};
    job.desc = from.desc;
    job.packet_len = from.packet_len;
    job.packet_start = from.packet_start;
    job.llr = from.llr;
    job.index = ++job_counter;
    return job;
  endfunction

  // Queue, tag, cookie and fresh buffers
  function automatic void place(mz_job job, int queue);
    int c = job.cbs();
    job.index = ++job_counter;
    job.queue = queue;
    job.set_field(MZ_D_TAG, 8, next_tag);
    next_tag = next_tag % 250 + 1;
    job.set_field(MZ_D_COOKIE, 16, $urandom_range(16'hFFFF, 0));
    job.set_field(MZ_D_OUT_ADDR, 64, alloc(job.tbs() / 8));
    job.set_field(MZ_D_CBS_ADDR, 64, alloc(16 * c));
    job.set_field(MZ_D_HARQ_ADDR, 64, alloc(c * job.stride()));
    job.set_field(MZ_D_IN_ADDR, 64, 0);
  endfunction

  function automatic void share_harq(mz_job job, mz_job owner);
    job.set_field(MZ_D_HARQ_ADDR, 64, owner.harq_addr());
  endfunction

  // Soft output into a fresh area of G bytes, which need not start on a 64-byte boundary for a
  // later block
  function automatic void soften(mz_job job);
    job.set_field(MZ_D_SOFT_EN, 1, 1);
    job.set_field(MZ_D_IN_ADDR, 64, alloc(job.g()));
  endfunction

  // Random LLR packets in place of the vector's, for jobs that are only drained
  function automatic void random_packets(mz_job job, int count, int e);
    job.llr.delete();
    job.packet_len.delete();
    job.packet_start.delete();
    for (int r = 0; r < count; r++) begin
      job.add_packet(e);
      for (int i = 0; i < e; i++) job.llr.push_back(8'($urandom()));
    end
  endfunction

  // Stored buffer of an earlier transmission, written as software would find it
  function automatic void preload(mz_job first);
    host.predict(first);
    foreach (first.exp_harq[i]) ddr.write_byte(first.harq_addr() + i, first.exp_harq[i]);
  endfunction

  task automatic run_job(mz_job job, int queue = -1);
    if (queue >= 0) job.queue = queue;
    host.submit(job);
    source.send(job, 0, job.packet_len.size());
  endtask

  // WAITS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // A wait ends the test as soon as it fails. A hung block would otherwise keep the
  // test running to the watchdog, because the end-of-test register reads never return.
  function automatic longint unsigned progress_mark();
    return longint'(ddr.rd_bursts) + longint'(ddr.wr_bursts) + longint'(host.records_seen) + stream_beats;
  endfunction

  // The job given, or every job when none is, is still out
  function automatic bit waiting_on(mz_job job);
    return (job == null) ? (host.outstanding_jobs() != 0) : !job.done;
  endfunction

  task automatic wait_jobs(mz_job job, int limit);
    int waited = 0;
    int still = 0;
    longint unsigned mark = progress_mark();
    while (waiting_on(job) && waited < limit && still < STALL_CYCLES) begin
      @(posedge clk);
      waited++;
      still = (progress_mark() == mark) ? still + 1 : 0;
      mark = progress_mark();
    end
    if (waiting_on(job)) begin
      fail($sformatf("%s not completed after %0d cycles, the last %0d without traffic",
                     (job == null) ? $sformatf("%0d jobs", host.outstanding_jobs()) : job.describe(),
                     waited, still));
      report();
    end
  endtask

  task automatic wait_done(mz_job job, int limit = 400000);
    wait_jobs(job, limit);
  endtask

  task automatic wait_all(int limit = 800000);
    wait_jobs(null, limit);
  endtask

  task automatic poll(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, int limit,
                      output bit [31:0] data);
    int waited = 0;
    forever begin
      host.read32(addr, data);
      if ((data & mask) == value) return;
      if (waited > limit) begin
        fail($sformatf("register %h = %h, waited for %h under mask %h", addr, data, value, mask));
        return;
      end
      wait_cycles(20);
      waited += 20;
    end
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    host.read32(addr, data);
    check((data & mask) == value, $sformatf("%s: register %h = %h, expected %h under mask %h",
                                            what, addr, data, value, mask));
  endtask

  // RESET AND SET-UP
  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    host.reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_after_reset();
    bit [31:0] data;
    host.read32(MZ_R_ID, data);
    check(data == MZ_ID_VALUE, $sformatf("ID register %h", data));
    host.read32(MZ_R_CAPS, data);
    check(data[19:0] == {4'(JOBS_PER_QUEUE), 4'(HARQ_W), 4'(LLR_W), 4'(LANES / 96), 4'(NUM_ENGINES)},
          $sformatf("CAPS register %h against the build parameters", data));
    expect_reg(MZ_R_CTRL, 32'h1, 0, "CTRL after reset");
    expect_reg(MZ_R_DRAIN, 32'hFF, 0, "DRAIN after reset");
    expect_reg(MZ_R_CNT_JOBS, '1, 0, "CNT_JOBS after reset");
    expect_reg(MZ_R_ERR, 32'h7FF, 0, "ERR after reset");
    for (int q = 0; q < 8; q++) begin
      expect_reg(host.qreg(q, MZ_RQ_CTRL), 32'h3, 0, "Q_CTRL after reset");
      expect_reg(host.qreg(q, MZ_RQ_SQ_HEAD), '1, 0, "SQ_HEAD after reset");
      expect_reg(host.qreg(q, MZ_RQ_CQ_TAIL), '1, 0, "CQ_TAIL after reset");
    end
  endtask

  task automatic setup_queue(int q, int sq_entries = 16, int cq_entries = 16);
    longint unsigned sq_addr = alloc(64 * sq_entries);
    longint unsigned cq_addr = alloc(64 * cq_entries);
    sq_addr = sq_addr >> 6 << 6;
    host.setup_queue(q, sq_addr, sq_entries, cq_addr, cq_entries);
    queues_used.push_back(q);
  endtask

  // END OF TEST
  task automatic finish_test();
    bit [31:0] data;
    int waited;
    wait_all();
    waited = 0;
    while ((source.busy() || ddr.outstanding() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(!source.busy(), "demapper still has packets to send");
    check(ddr.outstanding() == 0, $sformatf("%0d bursts still outstanding", ddr.outstanding()));
    if (check_idle_at_end) poll(MZ_R_STATUS, 32'h1, 32'h1, 5000, data);
    if (check_counters_at_end) begin
      expect_reg(MZ_R_CNT_JOBS, '1, host.records_seen, "CNT_JOBS");
      expect_reg(MZ_R_CNT_CBS, '1, host.cbs_decoded, "CNT_CBS");
      expect_reg(MZ_R_CNT_CB_FAIL, '1, host.cbs_failed, "CNT_CB_FAIL");
    end
    report();
  endtask

  function automatic void report();
    int outstanding = host.outstanding_jobs();
    int unsigned failed_assertions = assertion_fails();
    $display("test %s: %0d jobs, %0d records, %0d checks, %0d errors in %0d cycles", test_name,
             host.jobs.size(), host.records_seen, check_count, error_count, cycle);
    foreach (host.bytes_compared[kind])
      $display("compared: %0d %s bytes against the model", host.bytes_compared[kind], kind);
    if (mz_soft_map::blocks.size() != 0)
      $display("soft output: %0d blocks against the model, %0d without a record kept, %0d bytes at the bound, %0d beats and %0d status records checked at the port",
               host.soft_blocks_compared, host.soft_blocks_kept, host.soft_saturated,
               mz_soft_map::beats_checked, mz_soft_map::records_checked);
    if (host.keep_areas_checked != 0)
      $display("HARQ_KEEP: %0d HARQ areas found unchanged", host.keep_areas_checked);
    $display("memory: %0d read and %0d write bursts, %0d and %0d failed, at most %0d and %0d outstanding",
             ddr.rd_bursts, ddr.wr_bursts, ddr.rd_error_bursts, ddr.wr_error_bursts,
             ddr.max_reads_out, ddr.max_writes_out);
    if (failed_assertions != 0) $display("unit checkers: %0d failed assertions", failed_assertions);
    if (error_count == 0 && failed_assertions == 0 && outstanding == 0 && !source.busy())
      $display("PASS %s", test_name);
    else
      $error("FAIL %s: %0d errors, %0d failed assertions, %0d jobs outstanding", test_name, error_count,
             failed_assertions, outstanding);
    $finish;
  endfunction

  // TESTS
  `include "tb_mz_top_tests.svh"
  `include "tb_mz_top_tests_ed.svh"
  `include "tb_mz_top_tests_dl.svh"
  `include "tb_mz_top_tests_cbg_dl.svh"
  `include "tb_mz_top_tests_gaps.svh"
  `include "tb_mz_top_tests_cover.svh"
  `include "tb_mz_top_tests_closure.svh"
  `include "tb_mz_top_tests_corners.svh"
  `include "tb_mz_top_tests_soft.svh"
  `include "tb_mz_top_tests_cbg.svh"
  `include "tb_mz_top_tests_cbg2.svh"
  `include "tb_mz_top_tests_worst.svh"
  `include "tb_mz_top_tests_errs.svh"
  `include "tb_mz_top_tests_faults.svh"

  endclass

  mz_top_tests top_tests = new();

  // WATCHDOG
  initial begin
    watchdog_cycles = 2_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    wait (cycle >= watchdog_cycles);
    fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles));
    top_tests.report();
  end

  initial begin
    string bg_tables;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "single_cb";
    if (!$value$plusargs("VEC=%s", vector_dir)) vector_dir = "build/top_tb/vectors";
    if ($value$plusargs("BG_TABLES=%s", bg_tables)) begin
      if (mz_bg_load(bg_tables) != 0) $fatal(1, "base-graph table %s not loaded", bg_tables);
    end
    next_buffer = 64'h0000_0001_0000_0000;
    next_tag = 1;
    check_idle_at_end = 1;
    check_counters_at_end = 1;

    ddr = new(axi);
    source = new(axis);
    host = new(axil, ddr, source, LLR_W, HARQ_W, LANES);
    host.drive_idle();
    ddr.drive_idle();
    axis.tvalid = 1'b0;
    fork
      ddr.run();
      source.run();
      host.service();
    join_none

    $display("test %s: %0d engines, %0d lanes, LLR_W %0d, HARQ_W %0d, %0d jobs per queue",
             test_name, NUM_ENGINES, LANES, LLR_W, HARQ_W, JOBS_PER_QUEUE);
    top_tests.apply_reset(10);
    top_tests.run_test(test_name);
    top_tests.finish_test();
  end

endmodule
