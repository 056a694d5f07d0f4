// Testbench of mz_tbm for code-block groups, against the C model's grouping, merge and record.
module tb_mz_tbm;

  `include "mz_defs.vh"

  import "DPI-C" function int mz_dpi_job_reset();
  import "DPI-C" function int mz_dpi_job_set_desc(input int i, input int word);
  import "DPI-C" function int mz_dpi_job_set_ctx(input int i, input int word);
  import "DPI-C" function int mz_dpi_job_set_ctx_rd_err();
  import "DPI-C" function int mz_dpi_job_set_abort();
  import "DPI-C" function int mz_dpi_job_set_block(
    input int r,
    input int pass,
    input int iter,
    input int partial
  );
  import "DPI-C" function int mz_dpi_job_tally();
  import "DPI-C" function int mz_dpi_job_desc_err();
  import "DPI-C" function int mz_dpi_job_cprime();
  import "DPI-C" function int mz_dpi_job_ctx_read();
  import "DPI-C" function int mz_dpi_job_ctx_written();
  import "DPI-C" function int mz_dpi_job_ctx_word(input int w);
  import "DPI-C" function int mz_dpi_job_cpl_word(input int w);
  import "DPI-C" function int mz_dpi_job_block_e(input int j);
  import "DPI-C" function int mz_dpi_job_soft_offset(input int j);
  import "DPI-C" function int mz_dpi_cbg_block_of(
    input int c,
    input int n,
    input int cbgti,
    input int j
  );
  import "DPI-C" function int mz_dpi_cbg_group_of(input int c, input int n, input int r);
  import "DPI-C" function int mz_dpi_cbg_groups(input int c, input int n);

  localparam int CBP_W = MZ_CBP_W;
  localparam int STALL_CYCLES = 100000;  // without a completion
  localparam int QM = 2;

  // context kinds
  localparam int CTX_NONE = 0;
  localparam int CTX_GOOD = 1;
  localparam int CTX_READ_ERR = 2;
  localparam int CTX_TBS = 3;
  localparam int CTX_C = 4;
  localparam int CTX_M = 5;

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
  logic [          7:0] cbw_iter;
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
      .mz_tbm_cbw_iter_i    (cbw_iter),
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
  int unsigned jobs_done = 0;
  int unsigned ok_jobs = 0;
  longint unsigned cycle = 0;
  bit over_counts = 0;  // stored PASSED counts above the group size
  longint unsigned progress_cycle = 0;
  string stage = "reset";
  logic [511:0] last_desc = '0;  // for the watchdog

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_mz_tbm: %s", what);
    end
  endfunction

  function automatic void model_ok(int result, string what);
    check(result >= 0, $sformatf("model: %s returned %0d", what, result));
  endfunction

  // CASE
  typedef struct {
    string       name;
    int unsigned c;
    int unsigned n;             // 0 for a job without CBG_EN
    logic [7:0]  carried;
    int unsigned ea_count_cut;  // EA_COUNT = C' - this
    int unsigned ctx_kind;
    bit          abort;
    int unsigned ctx_delay;
    int unsigned zc;
    bit          aim_ok;        // every block passes and the remainder is made zero
  } case_t;

  // JOB
  class job_c;
    case_t                tc;
    logic [5:0]           id;
    logic [511:0]         desc;
    int unsigned          m;
    int unsigned          size[8];
    int unsigned          segment;
    bit                   crc24;
    int unsigned          tbs;
    int unsigned          blocks[$];  // r of each j
    int unsigned          sched;
    bit                   pass[$];
    int unsigned          iter[$];
    logic [23:0]          partial[$];
    logic [CBP_W-1:0]     answers[$];
    logic [MZ_X_USED-1:0] rec;
    bit                   reads;
    longint unsigned      ctx_cycle;

    function new(case_t tc_in, logic [5:0] id_in);
      int unsigned kp;
      int unsigned tbs_raw;
      int          r;
      logic [23:0] mask;
      logic [23:0] remainder;
      tc = tc_in;
      id = id_in;
      m = (tc.n == 0) ? 0 : mz_dpi_cbg_groups(tc.c, tc.n);
      kp = 22 * tc.zc;
      segment = (tc.c > 1) ? kp - 24 : kp;
      tbs_raw = tc.c * segment;
      crc24 = (tbs_raw - 24 > 3824);
      tbs = crc24 ? tbs_raw - 24 : tbs_raw - 16;
      mask = crc24 ? 24'hFFFFFF : 24'h00FFFF;
      for (int group = 0; group < 8; group++) size[group] = 0;
      for (int block = 0; block < tc.c && tc.n != 0; block++) begin
        size[mz_dpi_cbg_group_of(tc.c, tc.n, block)]++;
      end

      // scheduled blocks from the model
      for (int j = 0; j < 256; j++) begin
        r = mz_dpi_cbg_block_of(tc.c, tc.n, tc.carried, j);
        if (r < 0) break;
        blocks.push_back(r);
      end
      sched = blocks.size();
      reads = (tc.n != 0) && ((tc.carried & 8'((1 << m) - 1)) != 8'((1 << m) - 1));

      desc = '0;
      desc[MZ_D_OP+:2] = MZ_OP_DECODE;
      desc[MZ_D_SOFT_EN] = $urandom_range(0, 3) != 0;
      desc[MZ_D_HARQ_EN] = 1'b1;
      desc[MZ_D_ZC+:9] = tc.zc;
      desc[MZ_D_C+:8] = tc.c;
      desc[MZ_D_KP+:16] = kp;
      desc[MZ_D_K+:16] = kp;
      desc[MZ_D_NCB+:16] = 66 * tc.zc;
      desc[MZ_D_TBS+:24] = tbs;
      desc[MZ_D_QM+:4] = QM;
      desc[MZ_D_EA+:16] = QM * $urandom_range(1, 3000);
      desc[MZ_D_EB+:16] = QM * $urandom_range(1, 3000);
      desc[MZ_D_EA_COUNT+:8] = sched - tc.ea_count_cut;
      desc[MZ_D_MAX_ITER+:8] = 8'd20;
      desc[MZ_D_HARQ_ADDR+:64] = {26'($urandom_range(0, 15)), $urandom(), 6'd0};
      desc[MZ_D_IN_ADDR+:64] = {26'($urandom_range(0, 15)), $urandom(), 6'd0};
      desc[MZ_D_OUT_ADDR+:64] = {26'($urandom_range(0, 15)), $urandom(), 6'd0};
      desc[MZ_D_CBS_ADDR+:64] = {32'h0000_0004 + $urandom_range(0, 3), 26'h3FF_FFFF -
                                 26'($urandom_range(0, 40)), 6'd0};
      desc[MZ_D_CBG_EN] = (tc.n != 0);
      desc[MZ_D_CBG_MAX+:4] = tc.n;
      desc[MZ_D_CBGTI+:8] = tc.carried;

      // block results
      for (int j = 0; j < sched; j++) begin
        pass.push_back(tc.aim_ok || $urandom_range(0, 3) != 0);
        iter.push_back($urandom_range(1, 20));
        partial.push_back($urandom() & mask);
      end

      // stored context, with groups at M and above that must be ignored
      rec = '0;
      rec[MZ_X_C+:8] = (tc.ctx_kind == CTX_C) ? tc.c + 1 : tc.c;
      rec[MZ_X_M+:4] = (tc.ctx_kind == CTX_M) ? m ^ 1 : m;
      rec[MZ_X_TBS+:24] = (tc.ctx_kind == CTX_TBS) ? tbs + 8 : tbs;
      for (int group = 0; group < 8; group++) begin
        logic [31:0] stored = $urandom();
        if (group < m) begin
          stored[23:0] = stored[23:0] & mask;
          case ($urandom_range(0, 5))
            0: stored[31:24] = 8'($urandom_range(size[group] + 1, size[group] + 20));
            1: stored[31:24] = 8'($urandom_range(200, 255));
            2, 3: stored[31:24] = size[group];
            default: stored[31:24] = 8'($urandom_range(0, size[group]));
          endcase
          if (!over_counts && stored[31:24] > size[group]) stored[31:24] = size[group];
          if (tc.aim_ok) stored[31:24] = size[group];
        end
        rec[MZ_X_GROUP+group*MZ_X_GROUP_W+:MZ_X_GROUP_W] = stored;
      end

      // A zero remainder is reached through block C - 1, whose term is its partial remainder
      // itself. It sits in the last group, carried by this job or stored.
      if (tc.aim_ok && !tc.abort) begin
        model_ok(model_run(this), $sformatf("%s: aim", tc.name));
        remainder = 24'(mz_dpi_job_cpl_word(MZ_C_TB_CRC / 32) >> (MZ_C_TB_CRC % 32));
        if (sched != 0 && blocks[sched-1] == tc.c - 1) partial[sched-1] ^= remainder;
        else rec[MZ_X_GROUP+(m-1)*MZ_X_GROUP_W+:24] ^= remainder;
      end
    endfunction
  endclass

  // MODEL
  // The model sees the job as the block does: descriptor, context read and the block results.
  function automatic int model_run(job_c job);
    void'(mz_dpi_job_reset());
    for (int word = 0; word < 16; word++) void'(mz_dpi_job_set_desc(word, job.desc[32*word+:32]));
    if (job.reads) begin
      if (job.tc.ctx_kind == CTX_READ_ERR) void'(mz_dpi_job_set_ctx_rd_err());
      else
        for (int word = 0; word < MZ_X_USED / 32; word++) begin
          void'(mz_dpi_job_set_ctx(word, job.rec[32*word+:32]));
        end
    end
    if (job.tc.abort) void'(mz_dpi_job_set_abort());
    else
      for (int j = 0; j < job.sched; j++) begin
        void'(mz_dpi_job_set_block(job.blocks[j], job.pass[j], job.iter[j], job.partial[j]));
      end
    return mz_dpi_job_tally();
  endfunction

  // DRIVERS
  task automatic send_job(job_c job);
    check(job.reads == (job.tc.ctx_kind != CTX_NONE), $sformatf(
          "%s: case reads a context as set", job.tc.name));
    last_desc = job.desc;
    job_valid <= 1'b1;
    job_id    <= job.id;
    job_desc  <= job.desc;
    job_sched <= job.sched;
    @(posedge clk);
    job_valid <= 1'b0;
  endtask

  task automatic send_context(job_c job);
    if (job.reads) begin
      ctx_valid <= 1'b1;
      ctx_job   <= job.id;
      ctx_err   <= (job.tc.ctx_kind == CTX_READ_ERR);
      ctx_rec   <= (job.tc.ctx_kind == CTX_READ_ERR) ? '0 : job.rec;
      @(posedge clk);
      ctx_valid <= 1'b0;
      job.ctx_cycle = cycle;
    end
  endtask

  task automatic request_blocks(job_c job);
    fork
      for (int unsigned index = 0; index < job.sched; index++) begin
        cbq_valid <= 1'b1;
        cbq_job   <= job.id;
        cbq_cb    <= index;
        @(posedge clk);
        while (!cbq_ready) @(posedge clk);
        cbq_valid <= 1'b0;
      end
      while (job.answers.size() < job.sched) begin
        @(posedge clk);
        if (cbp_valid && cbp_ready) begin
          check(cbp_prm[MZ_P_CB+:8] == job.blocks[job.answers.size()], $sformatf(
                "%s: index %0d gives block %0d, expected %0d", job.tc.name, job.answers.size(),
                cbp_prm[MZ_P_CB+:8], job.blocks[job.answers.size()]));
          job.answers.push_back(cbp_prm);
        end
      end
    join
  endtask

  // One block's write-back and written events
  task automatic finish_block(job_c job, int unsigned index);
    wb_valid <= 1'b1;
    wb_job   <= job.id;
    wb_cb    <= job.blocks[index];
    @(posedge clk);
    wb_valid  <= 1'b0;
    cbw_valid <= 1'b1;
    cbw_job   <= job.id;
    cbw_cb    <= job.blocks[index];
    cbw_pass  <= job.pass[index];
    cbw_iter  <= job.iter[index];
    cbw_tbcrc <= job.partial[index];
    @(posedge clk);
    while (!cbw_ready) @(posedge clk);
    cbw_valid <= 1'b0;
  endtask

  // PARAMETER CHECK
  // The fields that follow j (E, soft output) and those that follow r (addresses, LAST_CB).
  function automatic void check_answers(job_c job);
    string name = job.tc.name;
    for (int j = 0; j < job.answers.size(); j++) begin
      logic [CBP_W-1:0] prm = job.answers[j];
      int unsigned r = job.blocks[j];
      int unsigned stride = ((66 * job.tc.zc + 63) / 64) * 64;
      logic [63:0] soft_addr = job.desc[MZ_D_IN_ADDR+:64] + 64'(mz_dpi_job_soft_offset(j));
      logic [63:0] out_addr = job.desc[MZ_D_OUT_ADDR+:64] + 64'(r * job.segment / 8);
      logic [63:0] cbs_addr = job.desc[MZ_D_CBS_ADDR+:64] + 64'(16 * r);
      logic [63:0] harq_addr = job.desc[MZ_D_HARQ_ADDR+:64] + 64'(r * stride);
      logic [1:0] tb_crc_sel = job.crc24 ? MZ_CRC_24A : MZ_CRC_16;
      logic [1:0] crc_sel = (job.tc.c > 1) ? MZ_CRC_24B : tb_crc_sel;
      string at = $sformatf("%s: j %0d (r %0d)", name, j, r);
      check(prm[MZ_P_JOB+:6] == job.id, $sformatf("%s: job %0d", at, prm[MZ_P_JOB+:6]));
      check(prm[MZ_P_E+:16] == mz_dpi_job_block_e(j), $sformatf(
            "%s: E %0d, expected %0d", at, prm[MZ_P_E+:16], mz_dpi_job_block_e(j)));
      check(prm[MZ_P_SOFT_EN] == job.desc[MZ_D_SOFT_EN], $sformatf("%s: SOFT_EN", at));
      if (job.desc[MZ_D_SOFT_EN]) begin
        check(prm[MZ_P_SOFT_ADDR+:64] == soft_addr, $sformatf(
              "%s: soft output at %h, expected %h", at, prm[MZ_P_SOFT_ADDR+:64], soft_addr));
      end
      check(prm[MZ_P_C+:8] == job.tc.c, $sformatf("%s: C %0d", at, prm[MZ_P_C+:8]));
      check(prm[MZ_P_LAST_CB] == (r == job.tc.c - 1), $sformatf("%s: LAST_CB", at));
      check(prm[MZ_P_SEG_BITS+:16] == job.segment, $sformatf(
            "%s: K' - L %0d, expected %0d", at, prm[MZ_P_SEG_BITS+:16], job.segment));
      check(prm[MZ_P_OUT_ADDR+:64] == out_addr, $sformatf(
            "%s: output at %h, expected %h", at, prm[MZ_P_OUT_ADDR+:64], out_addr));
      check(prm[MZ_P_CBS_ADDR+:64] == cbs_addr, $sformatf(
            "%s: status record at %h, expected %h", at, prm[MZ_P_CBS_ADDR+:64], cbs_addr));
      check(prm[MZ_P_HARQ_ADDR+:64] == harq_addr, $sformatf(
            "%s: HARQ area at %h, expected %h", at, prm[MZ_P_HARQ_ADDR+:64], harq_addr));
      check(prm[MZ_P_CRC_SEL+:2] == crc_sel && prm[MZ_P_TB_CRC_SEL+:2] == tb_crc_sel, $sformatf(
            "%s: CRC selects %0d and %0d", at, prm[MZ_P_CRC_SEL+:2], prm[MZ_P_TB_CRC_SEL+:2]));
    end
  endfunction

  // COMPLETION CHECK
  function automatic void check_done(job_c job);
    string            name = job.tc.name;
    int               status;
    logic [    511:0] expected_rec;
    logic [MZ_XW_W-1:0] expected_ctx;

    status = model_run(job);
    model_ok(status, $sformatf("%s: tally", name));
    check(mz_dpi_job_desc_err() == 0, $sformatf("%s: the model refuses the descriptor, code %0d",
                                                name, mz_dpi_job_desc_err()));
    check(mz_dpi_job_cprime() == job.sched, $sformatf("%s: model C' %0d, bench %0d", name,
                                                       mz_dpi_job_cprime(), job.sched));
    check(mz_dpi_job_ctx_read() == job.reads, $sformatf("%s: the model reads a context: %0d",
                                                         name, mz_dpi_job_ctx_read()));
    for (int word = 0; word < 16; word++) expected_rec[32*word+:32] = mz_dpi_job_cpl_word(word);
    expected_ctx = '0;
    if (mz_dpi_job_ctx_written() == 1) begin
      expected_ctx[MZ_XW_EN] = 1'b1;
      expected_ctx[MZ_XW_CARRIED+:8] = job.tc.carried;
      expected_ctx[MZ_XW_ADDR+:64] = job.desc[MZ_D_CBS_ADDR+:64] + 64 * ((job.tc.c + 3) / 4);
      for (int word = 0; word < MZ_X_USED / 32; word++) begin
        expected_ctx[MZ_XW_REC+32*word+:32] = mz_dpi_job_ctx_word(word);
      end
    end
    if (status == MZ_ST_OK) ok_jobs++;

    check(done_job == job.id, $sformatf("%s: done job %0d", name, done_job));
    if (job.reads) check(cycle > job.ctx_cycle, $sformatf("%s: done before the context", name));
    check(done_rec == expected_rec, $sformatf(
          {"%s: record STATUS %0d NUM_CB %0d CB_PASSED %0d MAX_ITER %0d TB_CRC_OK %0d ",
           "CBG_CTX_ERR %0d TB_CRC %h CBG_ACK %b ITER_SUM %0d, expected %0d %0d %0d %0d %0d %0d ",
           "%h %b %0d"}, name, done_rec[MZ_C_STATUS+:8], done_rec[MZ_C_NUM_CB+:8],
          done_rec[MZ_C_CB_PASSED+:8], done_rec[MZ_C_MAX_ITER+:8], done_rec[MZ_C_TB_CRC_OK],
          done_rec[MZ_C_CBG_CTX_ERR], done_rec[MZ_C_TB_CRC+:24], done_rec[MZ_C_CBG_ACK+:8],
          done_rec[MZ_C_ITER_SUM+:32], expected_rec[MZ_C_STATUS+:8],
          expected_rec[MZ_C_NUM_CB+:8], expected_rec[MZ_C_CB_PASSED+:8],
          expected_rec[MZ_C_MAX_ITER+:8], expected_rec[MZ_C_TB_CRC_OK],
          expected_rec[MZ_C_CBG_CTX_ERR], expected_rec[MZ_C_TB_CRC+:24],
          expected_rec[MZ_C_CBG_ACK+:8], expected_rec[MZ_C_ITER_SUM+:32]));
    check(done_ctx[MZ_XW_REC-1:0] == expected_ctx[MZ_XW_REC-1:0], $sformatf(
          "%s: context enable %0d, carried %b, at %h, expected %0d %b %h", name,
          done_ctx[MZ_XW_EN], done_ctx[MZ_XW_CARRIED+:8], done_ctx[MZ_XW_ADDR+:64],
          expected_ctx[MZ_XW_EN], expected_ctx[MZ_XW_CARRIED+:8], expected_ctx[MZ_XW_ADDR+:64]));
    check(done_ctx[MZ_XW_REC+:64] == expected_ctx[MZ_XW_REC+:64], $sformatf(
          "%s: context header %h, expected %h", name, done_ctx[MZ_XW_REC+:64],
          expected_ctx[MZ_XW_REC+:64]));
    for (int group = 0; group < 8; group++) begin
      int unsigned lsb = MZ_XW_REC + MZ_X_GROUP + group * MZ_X_GROUP_W;
      check(done_ctx[lsb+:MZ_X_GROUP_W] == expected_ctx[lsb+:MZ_X_GROUP_W], $sformatf(
            "%s: context group %0d %h, expected %h", name, group, done_ctx[lsb+:MZ_X_GROUP_W],
            expected_ctx[lsb+:MZ_X_GROUP_W]));
    end
    check_answers(job);
    jobs_done++;
    progress_cycle = cycle;
  endfunction

  // ONE JOB
  // The completion is watched from the start, because a job that reads no context can end before
  // a late context slot has passed.
  task automatic run_case(case_t tc, logic [5:0] id);
    job_c job = new(tc, id);
    $display("tb_mz_tbm: job %0d, %s", id, tc.name);
    @(posedge clk);
    send_job(job);
    fork
      begin
        repeat (tc.ctx_delay) @(posedge clk);
        send_context(job);
      end
      if (!tc.abort) begin
        stage = "requests";
        request_blocks(job);
        // reverse order, so that blocks finish out of order
        for (int index = job.sched - 1; index >= 0; index--) begin
          stage = $sformatf("block %0d", job.blocks[index]);
          finish_block(job, index);
        end
        stage = "completion";
      end else begin
        abort[id[5:3]] <= 1'b1;
      end
      begin
        while (!(done_valid && done_ready)) @(posedge clk);
        abort <= '0;
        check_done(job);
      end
    join
    @(posedge clk);
  endtask

  // TWO JOBS
  // Both contexts come in consecutive cycles while the first job's terms are being worked, the
  // blocks of both jobs alternate, and the completions are taken with random ready.
  task automatic run_pair(case_t first_case, case_t second_case, logic [5:0] first_id,
                          logic [5:0] second_id, int unsigned ctx_delay);
    job_c first = new(first_case, first_id);
    job_c second = new(second_case, second_id);
    job_c pending[$];
    int unsigned seen = 0;
    $display("tb_mz_tbm: jobs %0d and %0d, %s and %s", first_id, second_id, first_case.name,
             second_case.name);
    pending.push_back(first);
    pending.push_back(second);
    @(posedge clk);
    send_job(first);
    send_job(second);
    fork
      begin
        request_blocks(first);
        request_blocks(second);
        fork
          begin
            repeat (ctx_delay) @(posedge clk);
            send_context(first);
            send_context(second);
          end
          for (int index = 0; index < first.sched || index < second.sched; index++) begin
            if (index < first.sched) finish_block(first, index);
            if (index < second.sched) finish_block(second, index);
          end
        join
        stage = "pair completion";
      end
      while (seen < 2) begin
        @(posedge clk);
        done_ready <= $urandom_range(0, 1);
        if (done_valid && done_ready) begin
          bit found = 0;
          foreach (pending[index]) begin
            if (pending[index].id == done_job) begin
              check_done(pending[index]);
              pending.delete(index);
              found = 1;
              break;
            end
          end
          check(found, $sformatf("pair %s: completion of job %0d", first_case.name, done_job));
          seen++;
        end
      end
    join
    check(pending.size() == 0, $sformatf("pair %s: a job completed twice", first_case.name));
    done_ready <= 1'b1;
    @(posedge clk);
  endtask

  // RANDOM CASES
  localparam int ZC_CHOICES[8] = '{8, 16, 36, 64, 104, 176, 256, 384};

  function automatic case_t random_case(string name, bit may_abort);
    case_t tc;
    int unsigned m;
    int unsigned sched;
    logic [7:0] all;
    tc.c = $urandom_range(1, 40);
    tc.n = ($urandom_range(0, 7) == 0) ? 0 : 2 * $urandom_range(1, 4);
    tc.zc = ZC_CHOICES[$urandom_range(0, 7)];
    m = (tc.n == 0) ? 0 : mz_dpi_cbg_groups(tc.c, tc.n);
    all = 8'((1 << m) - 1);
    case ($urandom_range(0, 3))
      0: tc.carried = all;
      default: tc.carried = 8'($urandom()) & all;
    endcase
    if (tc.n != 0 && tc.carried == 0) tc.carried = 8'(1 << $urandom_range(0, m - 1));
    if (tc.n == 0) tc.carried = 0;
    sched = 0;
    while (mz_dpi_cbg_block_of(tc.c, tc.n, tc.carried, sched) >= 0) sched++;
    tc.ea_count_cut = $urandom_range(0, sched);
    tc.ctx_kind = CTX_NONE;
    if (tc.n != 0 && tc.carried != all) begin
      case ($urandom_range(0, 9))
        0: tc.ctx_kind = CTX_READ_ERR;
        1: tc.ctx_kind = CTX_TBS;
        2: tc.ctx_kind = CTX_C;
        3: tc.ctx_kind = CTX_M;
        default: tc.ctx_kind = CTX_GOOD;
      endcase
    end
    tc.abort = may_abort && $urandom_range(0, 9) == 0;
    tc.ctx_delay = $urandom_range(0, 3) == 0 ? $urandom_range(30, 400) : $urandom_range(0, 20);
    tc.aim_ok = $urandom_range(0, 2) == 0;
    tc.name = $sformatf("%s C %0d N %0d CBGTI %h Zc %0d context %0d%s", name, tc.c, tc.n,
                        tc.carried, tc.zc, tc.ctx_kind, tc.abort ? " aborted" : "");
    return tc;
  endfunction

  // WATCHDOG
  initial begin
    forever begin
      @(posedge clk);
      if (cycle - progress_cycle > STALL_CYCLES)
        $fatal(1, {"tb_mz_tbm: watchdog, no completion for %0d cycles (%0d done, at %s), ",
                   "last descriptor %h"}, STALL_CYCLES, jobs_done, stage, last_desc);
    end
  end

  // DIRECTED CASES
  case_t cases[$] = '{
      '{"plain C 5", 5, 0, 8'h00, 2, CTX_NONE, 0, 0, 16, 0},
      '{"plain C 4 passes", 4, 0, 8'h00, 0, CTX_NONE, 0, 0, 64, 1},
      '{"first C 5 N 4", 5, 4, 8'h0F, 1, CTX_NONE, 0, 0, 16, 0},
      '{"C 3 below N 8", 3, 8, 8'h07, 0, CTX_NONE, 0, 0, 16, 0},
      '{"C 1 N 2", 1, 2, 8'h01, 0, CTX_NONE, 0, 0, 16, 0},
      '{"C 1 N 2 CRC24A passes", 1, 2, 8'h01, 0, CTX_NONE, 0, 0, 384, 1},
      '{"C 12 N 6 even, groups 1 and 4", 12, 6, 8'h12, 1, CTX_GOOD, 0, 3, 16, 0},
      '{"C 13 N 4 uneven, group 0", 13, 4, 8'h01, 0, CTX_GOOD, 0, 40, 16, 0},
      '{"C 13 N 8 uneven, groups 5 to 7", 13, 8, 8'hE0, 2, CTX_GOOD, 0, 1, 16, 0},
      '{"C 11 N 4 group 2 passes", 11, 4, 8'h04, 0, CTX_GOOD, 0, 0, 36, 1},
      '{"C 11 N 4 last group stored passes", 11, 4, 8'h01, 0, CTX_GOOD, 0, 0, 36, 1},
      '{"C 7 N 2 read error", 7, 2, 8'h02, 0, CTX_READ_ERR, 0, 5, 16, 0},
      '{"C 9 N 4 TBS mismatch", 9, 4, 8'h06, 1, CTX_TBS, 0, 2, 16, 0},
      '{"C 9 N 4 C mismatch", 9, 4, 8'h06, 1, CTX_C, 0, 2, 16, 1},
      '{"C 9 N 4 M mismatch", 9, 4, 8'h06, 1, CTX_M, 0, 2, 16, 1},
      '{"C 10 N 4 aborted, waits for its context", 10, 4, 8'h04, 0, CTX_GOOD, 1, 300, 16, 0},
      '{"C 6 N 2 aborted, reads no context", 6, 2, 8'h03, 0, CTX_NONE, 1, 0, 16, 0},
      '{"C 20 N 8 groups 0 and 7", 20, 8, 8'h81, 1, CTX_GOOD, 0, 0, 16, 0},
      '{"C 40 N 8 every other group", 40, 8, 8'h55, 3, CTX_GOOD, 0, 10, 384, 0},
      '{"C 253 N 8 group 0", 253, 8, 8'h01, 0, CTX_GOOD, 0, 0, 8, 0},
      '{"C 254 N 8 groups 6 and 7", 254, 8, 8'hC0, 1, CTX_GOOD, 0, 5, 8, 0},
      '{"C 255 N 2 every group", 255, 2, 8'h03, 0, CTX_NONE, 0, 0, 8, 0}
  };

  int unsigned rounds = 60;
  int unsigned pairs = 12;

  initial begin
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("PAIRS=%d", pairs));
    over_counts = $test$plusargs("OVER_COUNTS");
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
    cbw_iter   = '0;
    cbw_tbcrc  = '0;
    done_ready = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    foreach (cases[index]) begin
      run_case(cases[index], {3'(index % 8), 1'b0, 2'(index % 4)});
      while (!idle) @(posedge clk);
    end

    for (int index = 0; index < rounds; index++) begin
      run_case(random_case($sformatf("random %0d", index), 1'b1),
               {3'($urandom_range(0, 7)), 1'b0, 2'($urandom_range(0, 3))});
      while (!idle) @(posedge clk);
    end

    run_pair('{"pair first C 11 N 4", 11, 4, 8'h09, 0, CTX_GOOD, 0, 0, 16, 0},
             '{"pair second C 6 N 8", 6, 8, 8'h2A, 1, CTX_GOOD, 0, 0, 16, 0}, 6'o12, 6'o23, 30);
    while (!idle) @(posedge clk);
    for (int index = 0; index < pairs; index++) begin
      automatic int unsigned first_queue = $urandom_range(0, 7);
      automatic int unsigned second_queue = (first_queue + $urandom_range(1, 7)) % 8;
      run_pair(random_case($sformatf("pair %0d first", index), 1'b0),
               random_case($sformatf("pair %0d second", index), 1'b0),
               {3'(first_queue), 1'b0, 2'($urandom_range(0, 3))},
               {3'(second_queue), 1'b0, 2'($urandom_range(0, 3))}, $urandom_range(0, 60));
      while (!idle) @(posedge clk);
    end

    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_tbm: %0d errors, %0d failed assertions", errors, mz_check_pkg::failures);
    $display("PASS tb_mz_tbm: %0d jobs (%0d OK), %0d checks, %0d cycles", jobs_done, ok_jobs,
             checks, cycle);
    $finish;
  end

endmodule
