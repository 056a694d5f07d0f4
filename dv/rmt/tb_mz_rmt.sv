// Testbench of mz_rmt against rate-matched output from the reference library.
module tb_mz_rmt;

  localparam int COLUMNS = 68;
  localparam int MAX_JOBS = 64;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint RATE_LIMIT_CYCLES = 1000;  // one BG1 block of E = 16,896 must leave within
  localparam int RATE_MIN_BITS = 64;  // sustained output bits per cycle

  typedef struct {
    int unsigned job;
    int unsigned cb;
    bit          first;
    bit          last;
    bit          bg;
    int unsigned zc;
    int unsigned kp;
    int unsigned k;
    int unsigned ncb;
    int unsigned e;
    int unsigned qm;
    int unsigned rv;
    longint unsigned out_addr;
    int unsigned bit_offset;
    bit          skip;
    bit          end_ok;  // with skip: the job ends normally
    int unsigned num_cb;
    int unsigned tb_crc;
    bit          in_rd_err;
    logic [383:0] columns[COLUMNS];
  } block_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     job;
  } request_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT PORTS
  logic         cw_wr_en;
  logic         cw_wr_buf;
  logic [  6:0] cw_wr_col;
  logic [383:0] cw_wr_data;
  wire  [  1:0] cw_free;
  logic         cb_valid;
  wire          cb_ready;
  block_t       cb;
  logic         cb_buf;
  wire          wrreq_valid;
  logic         wrreq_ready;
  wire  [ 63:0] wrreq_addr;
  wire  [ 15:0] wrreq_beats;
  wire  [  3:0] wrreq_id;
  wire  [ 15:0] wrreq_tag;
  logic         wrreq_issued;
  wire          wr_valid;
  logic         wr_ready;
  wire  [511:0] wr_data;
  wire  [ 63:0] wr_strb;
  wire          done_valid;
  logic         done_ready;
  wire  [  5:0] done_job;
  wire  [511:0] done_rec;
  wire          idle;

  mz_rmt u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_enc_cw_wr_en_i     (cw_wr_en),
      .mz_enc_cw_wr_buf_i    (cw_wr_buf),
      .mz_enc_cw_wr_col_i    (cw_wr_col),
      .mz_enc_cw_wr_data_i   (cw_wr_data),
      .mz_rmt_cw_free_o      (cw_free),
      .mz_enc_cb_valid_i     (cb_valid),
      .mz_rmt_cb_ready_o     (cb_ready),
      .mz_enc_cb_buf_i       (cb_buf),
      .mz_enc_cb_job_i       (cb.job[5:0]),
      .mz_enc_cb_cb_i        (cb.cb[7:0]),
      .mz_enc_cb_first_i     (cb.first),
      .mz_enc_cb_last_i      (cb.last),
      .mz_enc_cb_bg_i        (cb.bg),
      .mz_enc_cb_zc_i        (cb.zc[8:0]),
      .mz_enc_cb_kp_i        (cb.kp[15:0]),
      .mz_enc_cb_k_i         (cb.k[15:0]),
      .mz_enc_cb_ncb_i       (cb.ncb[15:0]),
      .mz_enc_cb_e_i         (cb.e[15:0]),
      .mz_enc_cb_qm_i        (cb.qm[3:0]),
      .mz_enc_cb_rv_i        (cb.rv[1:0]),
      .mz_enc_cb_out_addr_i  (cb.out_addr),
      .mz_enc_cb_bit_offset_i(cb.bit_offset),
      .mz_enc_cb_skip_i      (cb.skip),
      .mz_enc_cb_end_i       (cb.end_ok),
      .mz_enc_cb_num_cb_i    (cb.num_cb[7:0]),
      .mz_enc_cb_tb_crc_i    (cb.tb_crc[23:0]),
      .mz_enc_cb_in_rd_err_i (cb.in_rd_err),
      .mz_rmt_wrreq_valid_o  (wrreq_valid),
      .mz_rmt_wrreq_ready_i  (wrreq_ready),
      .mz_rmt_wrreq_addr_o   (wrreq_addr),
      .mz_rmt_wrreq_beats_o  (wrreq_beats),
      .mz_rmt_wrreq_id_o     (wrreq_id),
      .mz_rmt_wrreq_tag_o    (wrreq_tag),
      .mz_rmt_wrreq_issued_i (wrreq_issued),
      .mz_rmt_wr_valid_o     (wr_valid),
      .mz_rmt_wr_ready_i     (wr_ready),
      .mz_rmt_wr_data_o      (wr_data),
      .mz_rmt_wr_strb_o      (wr_strb),
      .mz_rmt_done_valid_o   (done_valid),
      .mz_rmt_done_ready_i   (done_ready),
      .mz_rmt_done_job_o     (done_job),
      .mz_rmt_done_rec_o     (done_rec),
      .mz_rmt_idle_o         (idle)
  );

  // EXPECTED RESULTS
  bit              job_known    [MAX_JOBS];
  bit              job_done     [MAX_JOBS];
  longint unsigned job_addr     [MAX_JOBS];
  int unsigned     job_bytes    [MAX_JOBS];
  int unsigned     job_limit    [MAX_JOBS];  // bytes the job may write, aborted or not
  int unsigned     job_status   [MAX_JOBS];
  int unsigned     job_num_cb   [MAX_JOBS];
  int unsigned     job_passed   [MAX_JOBS];
  int unsigned     job_tb_crc   [MAX_JOBS];
  int unsigned     job_in_rd_err[MAX_JOBS];
  byte unsigned    job_data     [MAX_JOBS][$];
  int unsigned     job_accepted [MAX_JOBS];  // requests taken
  int unsigned     job_issued   [MAX_JOBS];  // requests with every beat received
  longint          job_start    [MAX_JOBS];
  block_t          blocks[$];
  int              jobs_expected = 0;
  int              jobs_seen = 0;
  int unsigned     errors = 0;
  bit              fast = 0;
  bit              rate_check = 0;
  longint          cycle = 0;
  byte unsigned    memory[longint unsigned];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic read_vectors(input string path);
    int file;
    string kind;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fscanf(file, "%s", kind) != 1) $fatal(1, "%s ends without X", path);
      if (kind == "X") break;
      if (kind == "J") begin
        int unsigned job, bytes, status, num_cb, passed, tb_crc, in_rd_err, limit;
        longint unsigned addr;
        if ($fscanf(file, "%d %h %d %d %d %d %h %d %d", job, addr, bytes, status, num_cb, passed,
                    tb_crc, in_rd_err, limit) != 9)
          $fatal(1, "bad job line in %s", path);
        job_known[job]     = 1;
        job_addr[job]      = addr;
        job_bytes[job]     = bytes;
        job_limit[job]     = limit;
        job_status[job]    = status;
        job_num_cb[job]    = num_cb;
        job_passed[job]    = passed;
        job_tb_crc[job]    = tb_crc;
        job_in_rd_err[job] = in_rd_err;
        for (int index = 0; index < bytes; index++) begin
          int unsigned value;
          if ($fscanf(file, "%h", value) != 1) $fatal(1, "short data of job %0d", job);
          job_data[job].push_back(value[7:0]);
        end
        jobs_expected++;
      end else if (kind == "B") begin
        block_t block;
        int unsigned bg, first, last, skip, in_rd_err;
        if ($fscanf(file, "%d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %h %d", block.job,
                    block.cb, first, last, bg, block.zc, block.kp, block.k, block.ncb, block.e,
                    block.qm, block.rv, block.out_addr, block.bit_offset, skip, block.num_cb,
                    block.tb_crc, in_rd_err) != 18)
          $fatal(1, "bad block line in %s", path);
        block.first     = first[0];
        block.last      = last[0];
        block.bg        = bg[0];
        block.skip      = (skip != 0);
        block.end_ok    = (skip == 2);  // 2: a CBG job's last block, not scheduled, ends the job
        block.in_rd_err = in_rd_err[0];
        if (!block.skip) begin
          for (int col = 0; col < COLUMNS; col++) begin
            if ($fscanf(file, "%h", block.columns[col]) != 1) $fatal(1, "short code word");
          end
        end
        blocks.push_back(block);
      end else begin
        $fatal(1, "unknown line %s in %s", kind, path);
      end
    end
    $fclose(file);
  endtask

  // ENCODER STAND-IN
  // Columns go into alternate buffers once the block marks them free, then the block is handed
  // over. A skip carries no code word. A process here never writes one signal twice with <= in a
  // time step, because Verilator keeps the first of the two writes where the standard keeps the last.
  task automatic drive_blocks();
    bit next_buf = 0;
    foreach (blocks[index]) begin
      block_t block = blocks[index];
      if (!block.skip) begin
        while (!cw_free[next_buf]) @(posedge clk);
        for (int col = 0; col < COLUMNS; col++) begin
          while (!fast && ($urandom_range(0, 7) == 0)) begin
            cw_wr_en <= 1'b0;
            @(posedge clk);
          end
          cw_wr_en   <= 1'b1;
          cw_wr_buf  <= next_buf;
          cw_wr_col  <= col[6:0];
          cw_wr_data <= block.columns[col];
          @(posedge clk);
        end
        cw_wr_en <= 1'b0;
      end
      cb       <= block;
      cb_buf   <= next_buf;
      cb_valid <= 1'b1;
      @(posedge clk);
      while (!cb_ready) @(posedge clk);
      if (block.first) job_start[block.job] = cycle;
      cb_valid <= 1'b0;
      if (!block.skip) next_buf = !next_buf;
      @(posedge clk);
    end
  endtask

  // DMA STAND-IN
  // Requests and beats are matched in order. A request counts as issued once all its beats are
  // in, which is when the DMA could put its last burst on AW.
  request_t requests[$];
  int unsigned beat_index = 0;
  int issue_delay[$];
  int unsigned issue_jobs[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wrreq_ready <= 1'b0;
      wr_ready    <= 1'b0;
      done_ready  <= 1'b0;
    end else begin
      wrreq_ready <= fast || ($urandom_range(0, 3) != 0);
      wr_ready    <= fast || ($urandom_range(0, 4) != 0);
      done_ready  <= fast || ($urandom_range(0, 2) != 0);

      if (wrreq_valid && wrreq_ready) begin
        request_t request;
        automatic int unsigned job = wrreq_tag[5:0];
        request.addr  = wrreq_addr;
        request.beats = wrreq_beats;
        request.job   = job;
        if (!job_known[job]) fail($sformatf("request of unknown job %0d", job));
        if (wrreq_id != {1'b0, wrreq_tag[5:3]}) fail($sformatf("job %0d written with ID %0d", job, wrreq_id));
        if (wrreq_tag[15:6] != 0) fail($sformatf("tag %h is not a data tag", wrreq_tag));
        job_accepted[job]++;
        requests.push_back(request);
      end

      if (wr_valid && wr_ready) begin
        if (requests.size() == 0) begin
          fail("write beat without a request");
        end else begin
          automatic request_t request = requests[0];
          automatic longint unsigned base = request.addr + 64 * beat_index;
          for (int lane = 0; lane < 64; lane++) begin
            if (wr_strb[lane]) begin
              automatic longint unsigned byte_addr = base + lane;
              if (byte_addr < job_addr[request.job] ||
                  byte_addr >= job_addr[request.job] + job_limit[request.job])
                fail($sformatf("job %0d writes byte %h outside its output", request.job, byte_addr));
              memory[byte_addr] = wr_data[lane*8+:8];
            end
          end
          beat_index++;
          if (beat_index == request.beats) begin
            beat_index = 0;
            void'(requests.pop_front());
            issue_jobs.push_back(request.job);
            issue_delay.push_back(fast ? 0 : $urandom_range(0, 3));
          end
        end
      end
    end
  end

  // Issued pulses follow in order, each after its own delay
  initial begin
    wrreq_issued = 1'b0;
    forever begin
      automatic bit issue = 1'b0;
      @(posedge clk);
      if (issue_delay.size() != 0) begin
        if (issue_delay[0] > 0) begin
          issue_delay[0]--;
        end else begin
          void'(issue_delay.pop_front());
          job_issued[issue_jobs.pop_front()]++;
          issue = 1'b1;
        end
      end
      wrreq_issued <= issue;
    end
  end

  // COMPLETION CHECK
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      automatic int unsigned job = done_job;
      automatic int unsigned status = done_rec[7:0];
      jobs_seen++;
      if (!job_known[job] || job_done[job]) fail($sformatf("unexpected completion of job %0d", job));
      job_done[job] = 1;
      if (job_accepted[job] != job_issued[job])
        fail($sformatf("job %0d completes before its last request is issued", job));
      if (status != job_status[job])
        fail($sformatf("job %0d status %0d, expected %0d", job, status, job_status[job]));
      if (done_rec[71:64] != job_num_cb[job][7:0] || done_rec[79:72] != job_passed[job][7:0])
        fail($sformatf("job %0d NUM_CB %0d CB_PASSED %0d, expected %0d %0d", job, done_rec[71:64],
                       done_rec[79:72], job_num_cb[job], job_passed[job]));
      if (done_rec[119:96] != job_tb_crc[job][23:0] || done_rec[93] != job_in_rd_err[job][0])
        fail($sformatf("job %0d TB_CRC or IN_RD_ERR wrong", job));
      if (done_rec[63:0] != {56'd0, status[7:0]} || done_rec[92:80] != 0 || done_rec[95:94] != 0 ||
          done_rec[511:120] != 0)
        fail($sformatf("job %0d record has other bits set: %h", job, done_rec[159:0]));
      if (status != 3) begin
        automatic int wrong = 0;
        for (int index = 0; index < job_bytes[job]; index++) begin
          automatic longint unsigned byte_addr = job_addr[job] + index;
          if (!memory.exists(byte_addr) || memory[byte_addr] != job_data[job][index]) begin
            if (wrong < 8)
              $display("job %0d byte %0d: %h, expected %h", job, index,
                       memory.exists(byte_addr) ? memory[byte_addr] : 8'hxx, job_data[job][index]);
            wrong++;
          end
        end
        if (wrong != 0) fail($sformatf("job %0d: %0d of %0d output bytes wrong", job, wrong, job_bytes[job]));
      end
      if (rate_check) begin
        automatic longint cycles = cycle - job_start[job];
        automatic longint bits = 8 * longint'(job_bytes[job]);
        $display("rate: job %0d, %0d bits in %0d cycles, %0.1f bits per cycle", job, bits, cycles,
                 real'(bits) / real'(cycles));
        if (job_num_cb[job] == 1 && cycles >= RATE_LIMIT_CYCLES)
          fail($sformatf("one block took %0d cycles", cycles));
        if (job_num_cb[job] > 1 && bits < RATE_MIN_BITS * cycles)
          fail($sformatf("job %0d sustains %0.1f bits per cycle", job, real'(bits) / real'(cycles)));
      end
    end
  end

  // RUN
  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    fast = $test$plusargs("fast");
    rate_check = $test$plusargs("rate");
    read_vectors(path);

    rst_n      = 1'b0;
    cw_wr_en   = 1'b0;
    cw_wr_buf  = 1'b0;
    cw_wr_col  = 7'd0;
    cw_wr_data = '0;
    cb_valid   = 1'b0;
    cb_buf     = 1'b0;
    cb         = blocks[0];
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      drive_blocks();
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_rmt: watchdog after %0d cycles, %0d of %0d jobs done", WATCHDOG_CYCLES,
               jobs_seen, jobs_expected);
      end
    join_any
    while (jobs_seen < jobs_expected) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle after the last job");
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_rmt: %0d errors, %0d failed assertions", errors, mz_check_pkg::failures);
    $display("PASS tb_mz_rmt: %0d jobs, %0d code blocks", jobs_seen, blocks.size());
    $finish;
  end

endmodule
