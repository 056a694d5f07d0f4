// Testbench of mz_tbm for code-block groups, against a reference of grouping, terms and the merge.
module tb_mz_tbm;

  `include "mz_defs.vh"

  localparam int CBP_W = MZ_CBP_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ZC = 16;
  localparam int KP = 22 * ZC;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                 job_valid;
  logic [          5:0] job_id;
  logic [          7:0] job_err;
  logic [        511:0] job_desc;
  logic [          7:0] job_sched;
  logic [          7:0] abort;
  logic                 ctx_valid;
  logic [          5:0] ctx_job;
  logic                 ctx_err;
  logic [MZ_X_USED-1:0] ctx_rec;
  logic                 cbq_valid;
  wire                  cbq_ready;
  logic [          5:0] cbq_job;
  logic [          7:0] cbq_cb;
  wire                  cbp_valid;
  logic                 cbp_ready;
  wire  [    CBP_W-1:0] cbp_prm;
  logic                 wb_valid;
  logic [          5:0] wb_job;
  logic [          7:0] wb_cb;
  logic                 cbw_valid;
  wire                  cbw_ready;
  logic [          5:0] cbw_job;
  logic [          7:0] cbw_cb;
  logic                 cbw_pass;
  logic [         23:0] cbw_tbcrc;
  wire                  done_valid;
  logic                 done_ready;
  wire  [          5:0] done_job;
  wire  [        511:0] done_rec;
  wire  [  MZ_XW_W-1:0] done_ctx;
  wire                  idle;

  mz_tbm #(
      .NUM_ENGINES   (2),
      .JOBS_PER_QUEUE(4),
      .CBP_W         (CBP_W),
      .X_USED        (MZ_X_USED),
      .XW_W          (MZ_XW_W)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_tbm_job_valid_i   (job_valid),
      .mz_tbm_job_id_i      (job_id),
      .mz_tbm_job_err_i     (job_err),
      .mz_tbm_job_desc_i    (job_desc),
      .mz_tbm_job_sched_i   (job_sched),
      .mz_tbm_abort_i       (abort),
      .mz_tbm_closed_i      (1'b0),
      .mz_tbm_ctx_valid_i   (ctx_valid),
      .mz_tbm_ctx_job_i     (ctx_job),
      .mz_tbm_ctx_err_i     (ctx_err),
      .mz_tbm_ctx_rec_i     (ctx_rec),
      .mz_tbm_cbq_valid_i   (cbq_valid),
      .mz_tbm_cbq_ready_o   (cbq_ready),
      .mz_tbm_cbq_job_i     (cbq_job),
      .mz_tbm_cbq_cb_i      (cbq_cb),
      .mz_tbm_cbp_valid_o   (cbp_valid),
      .mz_tbm_cbp_ready_i   (cbp_ready),
      .mz_tbm_cbp_prm_o     (cbp_prm),
      .mz_tbm_wb_valid_i    (wb_valid),
      .mz_tbm_wb_job_i      (wb_job),
      .mz_tbm_wb_cb_i       (wb_cb),
      .mz_tbm_wb_rd_err_i   (1'b0),
      .mz_tbm_wb_wr_err_i   (1'b0),
      .mz_tbm_drop_valid_i  (1'b0),
      .mz_tbm_drop_job_i    (6'd0),
      .mz_tbm_drop_cb_i     (8'd0),
      .mz_tbm_cbw_valid_i   (cbw_valid),
      .mz_tbm_cbw_ready_o   (cbw_ready),
      .mz_tbm_cbw_job_i     (cbw_job),
      .mz_tbm_cbw_cb_i      (cbw_cb),
      .mz_tbm_cbw_pass_i    (cbw_pass),
      .mz_tbm_cbw_iter_i    (8'd3),
      .mz_tbm_cbw_fallback_i(1'b0),
      .mz_tbm_cbw_aborted_i (1'b0),
      .mz_tbm_cbw_tbcrc_i   (cbw_tbcrc),
      .mz_tbm_werr_valid_i  (1'b0),
      .mz_tbm_werr_job_i    (6'd0),
      .mz_tbm_done_valid_o  (done_valid),
      .mz_tbm_done_ready_i  (done_ready),
      .mz_tbm_done_job_o    (done_job),
      .mz_tbm_done_rec_o    (done_rec),
      .mz_tbm_done_ctx_o    (done_ctx),
      .mz_tbm_idle_o        (idle)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_mz_tbm: %s", what);
    end
  endfunction

  // REFERENCE
  // Grouping as in the specification, with divisions.
  function automatic int unsigned group_start(int unsigned c, int unsigned m, int unsigned group);
    int unsigned k1 = (c + m - 1) / m;
    int unsigned k2 = c / m;
    int unsigned m1 = c % m;
    if (group >= m) return c;
    return (group < m1) ? group * k1 : m1 * k1 + (group - m1) * k2;
  endfunction

  function automatic int unsigned group_of(int unsigned c, int unsigned m, int unsigned block);
    int unsigned group = 0;
    while (group + 1 < m && block >= group_start(c, m, group + 1)) group++;
    return group;
  endfunction

  // p x^e mod g, one power of x at a time
  function automatic logic [23:0] shifted_term(logic [23:0] p, int unsigned e, bit crc24);
    logic [23:0] value = p;
    for (int unsigned step = 0; step < e; step++) begin
      if (crc24) value = value[23] ? ({value[22:0], 1'b0} ^ 24'h864CFB) : {value[22:0], 1'b0};
      else value = value[15] ? ({8'd0, value[14:0], 1'b0} ^ 24'h001021) : {8'd0, value[14:0], 1'b0};
    end
    return value;
  endfunction

  // CASE
  typedef struct {
    string       name;
    int unsigned c;
    int unsigned n;  // 0 for a job without CBG_EN
    logic [7:0]  carried;
    int unsigned ea_count_cut;  // EA_COUNT = C' - this
    int unsigned ctx_kind;  // 0 none, 1 good, 2 read error, 3 header mismatch
    bit          abort;
    int unsigned ctx_delay;
  } case_t;

  // JOB
  class job_c;
    case_t                tc;
    logic [5:0]           id;
    logic [511:0]         desc;
    int unsigned          m;
    int unsigned          segment;
    bit                   crc24;
    int unsigned          tbs;
    int unsigned          blocks[$];
    int unsigned          sched;
    logic [31:0]          expected[8];
    logic [7:0]           below;
    logic [MZ_X_USED-1:0] rec;
    bit                   reads;
    longint unsigned      ctx_cycle;

    function new(case_t tc_in, logic [5:0] id_in);
      logic [31:0] stored;
      int unsigned tbs_raw;
      tc = tc_in;
      id = id_in;
      m = (tc.n == 0) ? 1 : (tc.c < tc.n) ? tc.c : tc.n;
      segment = (tc.c > 1) ? KP - 24 : KP;
      tbs_raw = tc.c * segment;
      crc24 = (tbs_raw - 24 > 3824);
      tbs = crc24 ? tbs_raw - 24 : tbs_raw - 16;

      desc = '0;
      desc[MZ_D_OP+:2] = MZ_OP_DECODE;
      desc[MZ_D_ZC+:9] = ZC;
      desc[MZ_D_C+:8] = tc.c;
      desc[MZ_D_KP+:16] = KP;
      desc[MZ_D_K+:16] = KP;
      desc[MZ_D_NCB+:16] = 66 * ZC;
      desc[MZ_D_TBS+:24] = tbs;
      desc[MZ_D_EA+:16] = 16'd1200;
      desc[MZ_D_EB+:16] = 16'd1272;
      desc[MZ_D_MAX_ITER+:8] = 8'd8;
      desc[MZ_D_HARQ_ADDR+:64] = 64'h0000_0001_0000_0000;
      desc[MZ_D_IN_ADDR+:64] = 64'h0000_0002_0000_0000;
      desc[MZ_D_OUT_ADDR+:64] = 64'h0000_0003_0000_0000;
      desc[MZ_D_CBS_ADDR+:64] = 64'h0000_0004_FFFF_FF00;
      desc[MZ_D_CBG_EN] = (tc.n != 0);
      desc[MZ_D_CBG_MAX+:4] = tc.n;
      desc[MZ_D_CBGTI+:8] = tc.carried;

      for (int unsigned block = 0; block < tc.c; block++) begin
        if (tc.n == 0 || tc.carried[group_of(tc.c, m, block)]) blocks.push_back(block);
      end
      sched = blocks.size();
      desc[MZ_D_EA_COUNT+:8] = sched - tc.ea_count_cut;
      below = '0;
      for (int group = 0; group < 8; group++) below[group] = (group < m);
      reads = (tc.n != 0) && ((tc.carried & below) != below);

      // stored context
      rec = '0;
      for (int group = 0; group < 8; group++) begin
        stored = '0;
        if (group < m) begin
          stored[23:0] = crc24 ? $urandom() : ($urandom() & 24'hFFFF);
          stored[31:24] = $urandom_range(0, group_start(tc.c, m, group + 1) -
                                         group_start(tc.c, m, group));
        end
        rec[MZ_X_GROUP+group*32+:32] = stored;
        expected[group] = '0;
        if (tc.n != 0 && group < m && !tc.carried[group] && tc.ctx_kind == 1) begin
          expected[group] = stored;
        end
      end
      rec[MZ_X_C+:8] = tc.c;
      rec[MZ_X_M+:4] = m;
      rec[MZ_X_TBS+:24] = (tc.ctx_kind == 3) ? tbs + 8 : tbs;
    endfunction
  endclass

  // DRIVERS
  task automatic send_job(job_c job);
    check(job.reads == (job.tc.ctx_kind != 0), $sformatf("%s: case reads a context as set",
                                                          job.tc.name));
    job_valid <= 1'b1;
    job_id    <= job.id;
    job_desc  <= job.desc;
    job_sched <= (job.tc.n != 0) ? job.sched : job.tc.c;
    @(posedge clk);
    job_valid <= 1'b0;
  endtask

  task automatic send_context(job_c job);
    if (job.reads) begin
      ctx_valid <= 1'b1;
      ctx_job   <= job.id;
      ctx_err   <= (job.tc.ctx_kind == 2);
      ctx_rec   <= job.rec;
      @(posedge clk);
      ctx_valid <= 1'b0;
      job.ctx_cycle = cycle;
    end
  endtask

  task automatic request_blocks(job_c job);
    int unsigned answers = 0;
    fork
      for (int unsigned index = 0; index < job.sched; index++) begin
        cbq_valid <= 1'b1;
        cbq_job   <= job.id;
        cbq_cb    <= index;
        @(posedge clk);
        while (!cbq_ready) @(posedge clk);
        cbq_valid <= 1'b0;
      end
      while (answers < job.sched) begin
        @(posedge clk);
        if (cbp_valid && cbp_ready) begin
          check(cbp_prm[MZ_P_CB+:8] == job.blocks[answers],
                $sformatf("%s: index %0d gives block %0d, expected %0d", job.tc.name, answers,
                          cbp_prm[MZ_P_CB+:8], job.blocks[answers]));
          answers++;
        end
      end
    join
  endtask

  // One block's write-back and written events, with a random pass flag and partial remainder.
  task automatic finish_block(job_c job, int unsigned index);
    logic [23:0] partial = job.crc24 ? $urandom() : ($urandom() & 24'hFFFF);
    bit pass = ($urandom_range(0, 3) != 0);
    int unsigned block = job.blocks[index];
    int unsigned group = (job.tc.n != 0) ? group_of(job.tc.c, job.m, block) : 0;
    wb_valid <= 1'b1;
    wb_job   <= job.id;
    wb_cb    <= block;
    @(posedge clk);
    wb_valid  <= 1'b0;
    cbw_valid <= 1'b1;
    cbw_job   <= job.id;
    cbw_cb    <= block;
    cbw_pass  <= pass;
    cbw_tbcrc <= partial;
    @(posedge clk);
    while (!cbw_ready) @(posedge clk);
    cbw_valid <= 1'b0;
    job.expected[group][23:0] ^= shifted_term(partial, job.segment * (job.tc.c - 1 - block),
                                              job.crc24);
    job.expected[group][31:24] += pass;
  endtask

  // COMPLETION CHECK
  task automatic check_done(job_c job);
    logic [23:0] remainder = '0;
    int unsigned passed_sum = 0;
    logic [7:0] ack = '0;
    bit all;
    string name = job.tc.name;
    case_t tc = job.tc;

    check(done_job == job.id, $sformatf("%s: done job %0d", name, done_job));
    if (job.reads) check(cycle > job.ctx_cycle, $sformatf("%s: done before the context", name));
    for (int group = 0; group < 8; group++) begin
      remainder ^= job.expected[group][23:0];
      passed_sum += job.expected[group][31:24];
      ack[group] = (group < job.m) && (job.expected[group][31:24] ==
                                       group_start(tc.c, job.m, group + 1) -
                                       group_start(tc.c, job.m, group));
    end
    if (tc.n == 0) ack = '0;
    all = (ack == job.below);

    if (tc.abort) begin
      check(done_rec[MZ_C_STATUS+:8] == MZ_ST_ABORTED, $sformatf("%s: status", name));
    end else begin
      check(done_rec[MZ_C_NUM_CB+:8] == tc.c, $sformatf("%s: NUM_CB", name));
      check(done_rec[MZ_C_CB_PASSED+:8] == passed_sum,
            $sformatf("%s: CB_PASSED %0d, expected %0d", name, done_rec[MZ_C_CB_PASSED+:8],
                      passed_sum));
      check(done_rec[MZ_C_TB_CRC+:24] == remainder,
            $sformatf("%s: TB_CRC %h, expected %h", name, done_rec[MZ_C_TB_CRC+:24], remainder));
      check(done_rec[MZ_C_TB_CRC_OK] == (remainder == 0), $sformatf("%s: TB_CRC_OK", name));
      check(done_rec[MZ_C_CBG_ACK+:8] == ack,
            $sformatf("%s: CBG_ACK %b, expected %b", name, done_rec[MZ_C_CBG_ACK+:8], ack));
      check(done_rec[MZ_C_STATUS+:8] == ((tc.n != 0) ? ((all && remainder == 0) ? MZ_ST_OK :
                                                           MZ_ST_DECODE_FAIL) :
                                            ((passed_sum == tc.c && remainder == 0) ? MZ_ST_OK :
                                             MZ_ST_DECODE_FAIL)),
            $sformatf("%s: status %0d", name, done_rec[MZ_C_STATUS+:8]));
      check(done_rec[MZ_C_CBG_CTX_ERR] == (tc.ctx_kind == 2 || tc.ctx_kind == 3),
            $sformatf("%s: CBG_CTX_ERR", name));
    end

    if (tc.n == 0) begin
      check(done_ctx == '0, $sformatf("%s: context without CBG_EN", name));
    end else begin
      check(done_ctx[MZ_XW_EN], $sformatf("%s: context enable", name));
      check(done_ctx[MZ_XW_CARRIED+:8] == tc.carried, $sformatf("%s: carried", name));
      check(done_ctx[MZ_XW_ADDR+:64] == job.desc[MZ_D_CBS_ADDR+:64] + 64 * ((tc.c + 3) / 4),
            $sformatf("%s: context address %h", name, done_ctx[MZ_XW_ADDR+:64]));
      check(done_ctx[MZ_XW_REC+MZ_X_C+:8] == tc.c && done_ctx[MZ_XW_REC+MZ_X_M+:4] == job.m &&
            done_ctx[MZ_XW_REC+MZ_X_TBS+:24] == job.tbs, $sformatf("%s: context header", name));
      for (int group = 0; group < 8; group++) begin
        logic [31:0] want = (tc.abort && tc.carried[group]) ? 32'd0 : job.expected[group];
        check(done_ctx[MZ_XW_REC+MZ_X_GROUP+group*32+:32] == want,
              $sformatf("%s: context group %0d %h, expected %h", name, group,
                        done_ctx[MZ_XW_REC+MZ_X_GROUP+group*32+:32], want));
      end
    end
  endtask

  // ONE JOB
  task automatic run_case(case_t tc, logic [5:0] id);
    job_c job = new(tc, id);
    @(posedge clk);
    send_job(job);
    fork
      begin
        repeat (tc.ctx_delay) @(posedge clk);
        send_context(job);
      end
      if (!tc.abort) begin
        request_blocks(job);
        // reverse order, so that blocks finish out of order
        for (int index = job.sched - 1; index >= 0; index--) finish_block(job, index);
      end else begin
        abort[id[5:3]] <= 1'b1;
      end
    join
    while (!(done_valid && done_ready)) @(posedge clk);
    abort <= '0;
    check_done(job);
    @(posedge clk);
  endtask

  // TWO JOBS
  // Both contexts come in consecutive cycles while the first job's terms are being worked, the
  // blocks of both jobs alternate, and the two completions are ready at about the same time.
  task automatic run_pair(case_t first_case, case_t second_case);
    job_c first = new(first_case, 6'o12);
    job_c second = new(second_case, 6'o23);
    job_c pending[$];
    int unsigned seen = 0;
    @(posedge clk);
    send_job(first);
    send_job(second);
    request_blocks(first);
    request_blocks(second);
    fork
      begin
        repeat (30) @(posedge clk);
        send_context(first);
        send_context(second);
      end
      for (int index = 0; index < first.sched || index < second.sched; index++) begin
        if (index < first.sched) finish_block(first, index);
        if (index < second.sched) finish_block(second, index);
      end
    join
    pending.push_back(first);
    pending.push_back(second);
    while (seen < 2) begin
      @(posedge clk);
      done_ready <= $urandom_range(0, 1);
      if (done_valid && done_ready) begin
        foreach (pending[index]) begin
          if (pending[index].id == done_job) begin
            check_done(pending[index]);
            pending.delete(index);
            break;
          end
        end
        seen++;
      end
    end
    check(pending.size() == 0, "pair: a job completed twice");
    done_ready <= 1'b1;
    @(posedge clk);
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_mz_tbm: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // CASES
  case_t cases[$] = '{
      '{"plain C 5", 5, 0, 8'h00, 2, 0, 0, 0},
      '{"first C 5 N 4", 5, 4, 8'h0F, 1, 0, 0, 0},
      '{"C 3 below N 8", 3, 8, 8'h07, 0, 0, 0, 0},
      '{"C 1 N 2", 1, 2, 8'h01, 0, 0, 0, 0},
      '{"C 12 N 6 even, groups 1 and 4", 12, 6, 8'h12, 1, 1, 0, 3},
      '{"C 13 N 4 uneven, group 0", 13, 4, 8'h01, 0, 1, 0, 40},
      '{"C 13 N 8 uneven, groups 5 to 7", 13, 8, 8'hE0, 2, 1, 0, 1},
      '{"C 7 N 2 read error", 7, 2, 8'h02, 0, 2, 0, 5},
      '{"C 9 N 4 header mismatch", 9, 4, 8'h06, 1, 3, 0, 2},
      '{"C 10 N 4 aborted, waits for its context", 10, 4, 8'h04, 0, 1, 1, 300},
      '{"C 20 N 8 groups 0 and 7", 20, 8, 8'h81, 1, 1, 0, 0}
  };

  initial begin
    rst_n      = 1'b0;
    job_valid  = 1'b0;
    job_id     = '0;
    job_err    = '0;
    job_desc   = '0;
    job_sched  = '0;
    abort      = '0;
    ctx_valid  = 1'b0;
    ctx_job    = '0;
    ctx_err    = 1'b0;
    ctx_rec    = '0;
    cbq_valid  = 1'b0;
    cbq_job    = '0;
    cbq_cb     = '0;
    cbp_ready  = 1'b1;
    wb_valid   = 1'b0;
    wb_job     = '0;
    wb_cb      = '0;
    cbw_valid  = 1'b0;
    cbw_job    = '0;
    cbw_cb     = '0;
    cbw_pass   = 1'b0;
    cbw_tbcrc  = '0;
    done_ready = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    foreach (cases[index]) begin
      run_case(cases[index], {3'(index % 8), 1'b0, 2'(index % 4)});
      while (!idle) @(posedge clk);
    end
    run_pair('{"pair first C 11 N 4", 11, 4, 8'h09, 0, 1, 0, 0},
             '{"pair second C 6 N 8", 6, 8, 8'h2A, 1, 1, 0, 0});
    while (!idle) @(posedge clk);
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_tbm: %0d errors, %0d failed assertions", errors, mz_check_pkg::failures);
    $display("PASS tb_mz_tbm: %0d cases and a pair, %0d checks, %0d cycles", cases.size(), checks,
             cycle);
    $finish;
  end

endmodule
