// Testbench of the CBG context writes of mz_opk: write order, data, rewrites and done pulses.
module tb_mz_opk_ctx;

`include "mz_defs.vh"

  localparam int ENGINES = 2;
  localparam int REC_BITS = 160;
  localparam int RANDOM_JOBS = 24;  // per queue
  localparam int JOB_TIMEOUT = 5000;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [       ENGINES-1:0] hb_ready;
  logic [       ENGINES-1:0] res_ready;
  logic                      cbw_valid;
  logic [               5:0] cbw_job;
  logic [               7:0] cbw_cb;
  logic                      cbw_pass;
  logic [               7:0] cbw_iter;
  logic                      cbw_fallback;
  logic                      cbw_aborted;
  logic [              23:0] cbw_tbcrc;
  logic                      werr_valid;
  logic [               5:0] werr_job;
  logic                      cpl_valid = 1'b0;
  logic                      cpl_ready;
  logic [              63:0] cpl_addr = '0;
  logic [               2:0] cpl_queue = '0;
  logic [               5:0] cpl_job = '0;
  logic [             511:0] cpl_rec = '0;
  logic [       MZ_XW_W-1:0] cpl_ctx = '0;
  logic                      done_valid;
  logic [               2:0] done_queue;
  logic                      done_err;
  logic                      wrreq_valid;
  logic                      wrreq_ready;
  logic [              63:0] wrreq_addr;
  logic [              15:0] wrreq_beats;
  logic [               3:0] wrreq_id;
  logic [              15:0] wrreq_tag;
  logic                      wr_valid;
  logic                      wr_ready;
  logic [             511:0] wr_data;
  logic [              63:0] wr_strb;
  logic                      wr_last;
  logic                      wrrsp_valid;
  logic [              15:0] wrrsp_tag;
  logic                      wrrsp_err;
  logic                      sor_wrrsp_valid;
  logic                      idle;

  mz_opk #(
      .NUM_ENGINES(ENGINES)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_opk_hb_valid_i       ('0),
      .mz_opk_hb_ready_o       (hb_ready),
      .mz_opk_hb_data_i        ('0),
      .mz_opk_hb_nbits_i       ('0),
      .mz_opk_hb_last_i        ('0),
      .mz_opk_res_valid_i      ('0),
      .mz_opk_res_ready_o      (res_ready),
      .mz_opk_res_pass_i       ('0),
      .mz_opk_res_crc_ok_i     ('0),
      .mz_opk_res_syn_zero_i   ('0),
      .mz_opk_res_fallback_i   ('0),
      .mz_opk_res_aborted_i    ('0),
      .mz_opk_res_iter_i       ('0),
      .mz_opk_res_ed_iter_i    ('0),
      .mz_opk_res_crc_i        ('0),
      .mz_opk_res_app_writes_i ('0),
      .mz_opk_res_decided_sum_i('0),
      .mz_opk_eng_job_i        ('0),
      .mz_opk_eng_cb_i         ('0),
      .mz_opk_eng_prm_i        ('0),
      .mz_opk_sor_done_i       ('0),
      .mz_opk_wb_valid_i       (1'b0),
      .mz_opk_wb_job_i         (6'd0),
      .mz_opk_wb_cb_i          (8'd0),
      .mz_opk_wb_rd_err_i      (1'b0),
      .mz_opk_wb_wr_err_i      (1'b0),
      .mz_opk_drop_valid_i     (1'b0),
      .mz_opk_drop_job_i       (6'd0),
      .mz_opk_drop_cb_i        (8'd0),
      .mz_opk_done_valid_i     (1'b0),
      .mz_opk_done_ready_i     (1'b0),
      .mz_opk_done_job_i       (6'd0),
      .mz_opk_cbw_valid_o      (cbw_valid),
      .mz_opk_cbw_ready_i      (1'b1),
      .mz_opk_cbw_job_o        (cbw_job),
      .mz_opk_cbw_cb_o         (cbw_cb),
      .mz_opk_cbw_pass_o       (cbw_pass),
      .mz_opk_cbw_iter_o       (cbw_iter),
      .mz_opk_cbw_fallback_o   (cbw_fallback),
      .mz_opk_cbw_aborted_o    (cbw_aborted),
      .mz_opk_cbw_tbcrc_o      (cbw_tbcrc),
      .mz_opk_werr_valid_o     (werr_valid),
      .mz_opk_werr_job_o       (werr_job),
      .mz_opk_cpl_valid_i      (cpl_valid),
      .mz_opk_cpl_ready_o      (cpl_ready),
      .mz_opk_cpl_addr_i       (cpl_addr),
      .mz_opk_cpl_queue_i      (cpl_queue),
      .mz_opk_cpl_job_i        (cpl_job),
      .mz_opk_cpl_rec_i        (cpl_rec),
      .mz_opk_cpl_ctx_i        (cpl_ctx),
      .mz_opk_cpl_done_valid_o (done_valid),
      .mz_opk_cpl_done_queue_o (done_queue),
      .mz_opk_cpl_done_err_o   (done_err),
      .mz_opk_wrreq_valid_o    (wrreq_valid),
      .mz_opk_wrreq_ready_i    (wrreq_ready),
      .mz_opk_wrreq_addr_o     (wrreq_addr),
      .mz_opk_wrreq_beats_o    (wrreq_beats),
      .mz_opk_wrreq_id_o       (wrreq_id),
      .mz_opk_wrreq_tag_o      (wrreq_tag),
      .mz_opk_wr_valid_o       (wr_valid),
      .mz_opk_wr_ready_i       (wr_ready),
      .mz_opk_wr_data_o        (wr_data),
      .mz_opk_wr_strb_o        (wr_strb),
      .mz_opk_wr_last_o        (wr_last),
      .mz_opk_wrrsp_valid_i    (wrrsp_valid),
      .mz_opk_wrrsp_tag_i      (wrrsp_tag),
      .mz_opk_wrrsp_err_i      (wrrsp_err),
      .mz_opk_enc_wrrsp_valid_i(1'b0),
      .mz_opk_sor_wrrsp_valid_i(sor_wrrsp_valid),
      .mz_opk_idle_o           (idle)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned jobs_checked = 0;
  int unsigned contexts_checked = 0;
  int unsigned rewrites_checked = 0;
  int unsigned context_errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // MEMORY SIDE
  // Writes complete at their last beat and are answered in that order, after 2 to 30 cycles.
  class Write;
    logic [ 63:0] addr;
    logic [ 15:0] beats;
    logic [  3:0] id;
    logic [ 15:0] tag;
    logic [511:0] data;
    logic [ 63:0] strb;
    int           beats_seen;
    bit           err;
    int unsigned  order;
    int unsigned  answered;
  endclass

  Write             open_writes[$];
  Write             answers[$];
  Write             seen[MZ_NUM_QUEUES][$];
  int unsigned      answer_due[$];
  int unsigned      writes_done = 0;
  int unsigned      fail_left[logic [63:0]];  // planned error responses per address
  int unsigned      random_error_pct = 0;
  int unsigned      ready_pct = 70;
  logic      [5:0]  injects[$];
  int unsigned      injected[64];
  int unsigned      werr_count[64];
  int unsigned      done_cycle[MZ_NUM_QUEUES];
  bit               done_seen[MZ_NUM_QUEUES];
  bit               done_err_seen[MZ_NUM_QUEUES];

  function automatic bit decide_error(input logic [63:0] addr);
    if (fail_left.exists(addr) && fail_left[addr] != 0) begin
      fail_left[addr]--;
      return 1'b1;
    end
    return ($urandom_range(99) < random_error_pct);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      wrreq_ready     <= 1'b0;
      wr_ready        <= 1'b0;
      wrrsp_valid     <= 1'b0;
      wrrsp_tag       <= 16'd0;
      wrrsp_err       <= 1'b0;
      sor_wrrsp_valid <= 1'b0;
    end else begin
      if (wrreq_valid && wrreq_ready) begin
        automatic Write request = new();
        request.addr       = wrreq_addr;
        request.beats      = wrreq_beats;
        request.id         = wrreq_id;
        request.tag        = wrreq_tag;
        request.beats_seen = 0;
        open_writes.push_back(request);
      end

      if (wr_valid && wr_ready) begin
        if (open_writes.size() == 0) begin
          fail("write beat without a request");
        end else begin
          automatic Write write = open_writes[0];
          if (write.beats_seen == 0) begin
            write.data = wr_data;
            write.strb = wr_strb;
          end
          write.beats_seen++;
          if (wr_last != (write.beats_seen == write.beats)) fail("WLAST off the request's beat count");
          if (wr_last) begin
            void'(open_writes.pop_front());
            write.err   = decide_error(write.addr);
            write.order = writes_done++;
            if (write.id >= MZ_NUM_QUEUES) fail($sformatf("write on ID %0d", write.id));
            else seen[write.id].push_back(write);
            answers.push_back(write);
            answer_due.push_back(((answer_due.size() != 0) ? answer_due[$] : cycle) +
                                 $urandom_range(30, 2));
          end
        end
      end

      wrrsp_valid     <= 1'b0;
      wrrsp_err       <= 1'b0;
      sor_wrrsp_valid <= 1'b0;
      if (answers.size() != 0 && answer_due[0] <= cycle) begin
        automatic Write write = answers.pop_front();
        void'(answer_due.pop_front());
        write.answered = cycle;
        wrrsp_valid <= 1'b1;
        wrrsp_tag   <= write.tag;
        wrrsp_err   <= write.err;
      end else if (injects.size() != 0) begin
        // a soft-output write error of the job, on the shared response lines
        sor_wrrsp_valid <= 1'b1;
        wrrsp_tag       <= {2'b00, 8'd0, injects[0]};
        wrrsp_err       <= 1'b1;
        injected[injects[0]]++;
        void'(injects.pop_front());
      end

      wrreq_ready <= ($urandom_range(99) < ready_pct);
      wr_ready    <= ($urandom_range(99) < ready_pct);
    end
  end

  // JOB FRONT END SIDE
  always @(posedge clk) begin
    if (rst_n && werr_valid) werr_count[werr_job]++;
    if (rst_n && done_valid) begin
      if (done_seen[done_queue]) fail($sformatf("second done for queue %0d", done_queue));
      done_seen[done_queue]     = 1'b1;
      done_err_seen[done_queue] = done_err;
      done_cycle[done_queue]    = cycle;
    end
  end

  // RULES
  function automatic logic [MZ_X_USED-1:0] emptied(input logic [MZ_X_USED-1:0] context_record,
                                                   input logic [7:0] carried);
    for (int group = 0; group < MZ_CBG_GROUPS; group++) begin
      if (carried[group]) context_record[MZ_X_GROUP+group*MZ_X_GROUP_W+:MZ_X_GROUP_W] = '0;
    end
    return context_record;
  endfunction

  function automatic logic [511:0] rewritten(input logic [511:0] record, input bit context_en,
                                             input logic [7:0] carried);
    record[MZ_C_STATUS+:8]   = MZ_ST_WRITE_ERR;
    record[MZ_C_DATA_WR_ERR] = 1'b1;
    if (context_en) record[MZ_C_CBG_ACK+:8] = record[MZ_C_CBG_ACK+:8] & ~carried;
    return record;
  endfunction

  function automatic logic [MZ_X_USED-1:0] random_context(input int groups);
    logic [MZ_X_USED-1:0] context_record = '0;
    context_record[MZ_X_C+:8]    = 8'($urandom_range(8 * groups, groups));
    context_record[MZ_X_M+:4]    = 4'(groups);
    context_record[MZ_X_TBS+:24] = 24'($urandom);
    for (int group = 0; group < groups; group++) begin
      context_record[MZ_X_GROUP+group*MZ_X_GROUP_W+MZ_X_TERM+:24]  = 24'($urandom);
      context_record[MZ_X_GROUP+group*MZ_X_GROUP_W+MZ_X_PASSED+:8] = 8'($urandom_range(4));
    end
    return context_record;
  endfunction

  function automatic logic [511:0] random_record(input int queue);
    logic [511:0] record = '0;
    record[REC_BITS-1:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    record[MZ_C_STATUS+:8] = 8'($urandom_range(1));
    record[MZ_C_QUEUE+:3] = 3'(queue);
    record[MZ_C_DATA_WR_ERR] = 1'b0;
    return record;
  endfunction

  task automatic expect_write(input int queue, input int index, input logic [63:0] addr,
                              input logic [511:0] data, input string what);
    Write write;
    if (index >= seen[queue].size()) begin
      fail($sformatf("queue %0d: %s missing, %0d writes seen", queue, what, seen[queue].size()));
      return;
    end
    write = seen[queue][index];
    if (write.addr != addr || write.beats != 16'd1 || write.strb != '1 || write.data != data) begin
      fail($sformatf("queue %0d: %s at %h (%0d beats, strobes %h), expected at %h, data %s", queue,
                     what, write.addr, write.beats, write.strb, addr,
                     (write.data == data) ? "equal" : "differs"));
    end
  endtask

  // The front end offers one record at a time, and at most one per queue until its done.
  semaphore offer_port = new(1);

  task automatic offer(input int queue, input logic [5:0] job, input logic [63:0] addr,
                       input logic [511:0] record, input logic [MZ_XW_W-1:0] context_word);
    offer_port.get(1);
    @(negedge clk);
    cpl_valid = 1'b1;
    cpl_queue = 3'(queue);
    cpl_job   = job;
    cpl_addr  = addr;
    cpl_rec   = record;
    cpl_ctx   = context_word;
    #1;
    while (!cpl_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cpl_valid = 1'b0;
    cpl_ctx   = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                 $urandom, $urandom, $urandom, $urandom, $urandom};
    cpl_rec   = '0;
    offer_port.put(1);
  endtask

  // One job's record on a queue, checked against the rules from the errors the memory gave.
  // data_error marks the job with a soft-output write error before its record is offered.
  task automatic run_job(input int queue, input bit context_en, input bit data_error,
                         input logic [7:0] carried, input int groups, input int context_failures,
                         input bit plan_record_error);
    logic [5:0] job = {3'(queue), 3'($urandom_range(7))};
    logic [63:0] record_addr = {32'h0001_0000, 17'(queue), 9'($urandom), 6'd0};
    logic [63:0] context_addr = {32'h0002_0000, 17'(queue), 9'($urandom), 6'd0};
    logic [511:0] record = random_record(queue);
    logic [MZ_X_USED-1:0] context_record = random_context(groups);
    logic [MZ_XW_W-1:0] context_word;
    int index = 0;
    bit context_err = 1'b0;
    bit record_err;
    bit final_err;
    bit rewrite;
    int unsigned start = cycle;
    int unsigned inject_target;

    record[MZ_C_CBG_ACK+:8] = 8'($urandom);
    context_word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                    $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    context_word[MZ_XW_EN] = context_en;
    if (context_en) begin
      context_word[MZ_XW_CARRIED+:8]     = carried;
      context_word[MZ_XW_ADDR+:64]       = context_addr;
      context_word[MZ_XW_REC+:MZ_X_USED] = context_record;
    end
    if (context_failures != 0) fail_left[context_addr] = context_failures;
    if (plan_record_error) fail_left[record_addr] = 1;
    werr_count[job] = 0;
    done_seen[queue] = 1'b0;
    seen[queue].delete();

    if (data_error) begin
      inject_target = injected[job] + 1;
      injects.push_back(job);
      wait (injected[job] >= inject_target);
      @(posedge clk);
    end
    offer(queue, job, record_addr, record, context_word);

    while (!done_seen[queue]) begin
      @(posedge clk);
      if (cycle - start > JOB_TIMEOUT) begin
        fail($sformatf("queue %0d: no done within %0d cycles", queue, JOB_TIMEOUT));
        return;
      end
    end

    if (context_en) begin
      expect_write(queue, index, context_addr, {192'd0, context_record}, "context");
      if (index < seen[queue].size()) context_err = seen[queue][index].err;
      index++;
      contexts_checked++;
    end
    expect_write(queue, index, record_addr, record, "record");
    record_err = (index < seen[queue].size()) ? seen[queue][index].err : 1'b0;
    index++;
    final_err = record_err;
    rewrite = (data_error || context_err) && !record_err;
    if (rewrite) begin
      if (context_en) begin
        expect_write(queue, index, context_addr, {192'd0, emptied(context_record, carried)},
                     "rewritten context");
        if (index < seen[queue].size() && seen[queue][index].err) context_err = 1'b1;
        index++;
      end
      expect_write(queue, index, record_addr, rewritten(record, context_en, carried),
                   "rewritten record");
      final_err = (index < seen[queue].size()) ? seen[queue][index].err : 1'b0;
      index++;
      rewrites_checked++;
    end
    if (seen[queue].size() != index) begin
      fail($sformatf("queue %0d: %0d writes, expected %0d", queue, seen[queue].size(), index));
    end

    // each context is followed at once by its record, and the done by the last response
    for (int write = 0; write + 1 < index && write + 1 < seen[queue].size(); write++) begin
      if (seen[queue][write].addr == context_addr &&
          seen[queue][write+1].order != seen[queue][write].order + 1) begin
        fail($sformatf("queue %0d: another write between a context and its record", queue));
      end
    end
    if (index <= seen[queue].size() && done_cycle[queue] <= seen[queue][index-1].answered) begin
      fail($sformatf("queue %0d: done before the record's response", queue));
    end
    if (done_err_seen[queue] != final_err) begin
      fail($sformatf("queue %0d: done error %0b, expected %0b", queue, done_err_seen[queue],
                     final_err));
    end
    if (context_err && werr_count[job] == 0) begin
      fail($sformatf("queue %0d: context write error not reported as a data write error", queue));
    end
    if (!context_err && !data_error && werr_count[job] != 0) begin
      fail($sformatf("queue %0d: write error reported for a job without one", queue));
    end
    if (context_err) context_errors++;
    jobs_checked++;
  endtask

  task automatic random_jobs(input int queue);
    repeat (RANDOM_JOBS) begin
      int groups = $urandom_range(MZ_CBG_GROUPS, 1);
      logic [7:0] carried = 8'($urandom_range((1 << groups) - 1, 1));
      run_job(queue, $urandom_range(3) != 0, $urandom_range(5) == 0, carried, groups, 0, 1'b0);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        // record without a context
        run_job(3, 1'b0, 1'b0, 8'h00, 1, 0, 1'b0);
        // context and record
        run_job(1, 1'b1, 1'b0, 8'h01, 2, 0, 1'b0);
        // DR20: C = 2, N = 2, both groups carried, a data write error of the job
        run_job(2, 1'b1, 1'b1, 8'h03, 2, 0, 1'b0);
        // context write error
        run_job(4, 1'b1, 1'b0, 8'h05, 3, 1, 1'b0);
        // context write error on the first write and on the rewrite
        run_job(5, 1'b1, 1'b0, 8'h02, 2, 2, 1'b0);
        // record write error after its context
        run_job(6, 1'b1, 1'b0, 8'h01, 1, 0, 1'b1);
        // data write error without a context: the record is rewritten as before
        run_job(7, 1'b0, 1'b1, 8'h00, 1, 0, 1'b0);
        // record write error and data write error: no rewrite
        run_job(0, 1'b1, 1'b1, 8'h01, 1, 0, 1'b1);

        // every queue at once, with random errors on a tenth of the writes
        random_error_pct = 10;
        ready_pct = 50;
        for (int queue = 0; queue < MZ_NUM_QUEUES; queue++) begin
          automatic int queue_copy = queue;
          fork
            random_jobs(queue_copy);
          join_none
        end
        wait fork;
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_opk_ctx: watchdog after %0d cycles, %0d jobs checked", WATCHDOG_CYCLES,
               jobs_checked);
      end
    join_any
    disable fork;
    repeat (40) @(posedge clk);

    if (!idle) fail("not idle after the last job");
    if (answers.size() != 0 || open_writes.size() != 0) fail("writes left over");
    if (rewrites_checked == 0 || context_errors == 0) fail("no rewrite or no context error seen");
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_opk_ctx: %0d errors, %0d failed assertions", errors, mz_check_pkg::failures);
    $display("PASS tb_mz_opk_ctx: %0d jobs, %0d contexts, %0d rewrites, %0d context errors, %0d cycles",
             jobs_checked, contexts_checked, rewrites_checked, context_errors, cycle);
    $finish;
  end

endmodule
