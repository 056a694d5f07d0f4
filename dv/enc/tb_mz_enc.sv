`timescale 1ns / 1ps

module tb_mz_enc #(
    parameter integer LANES = 384
);

  localparam integer MAX_JOBS = 64;
  localparam integer MAX_COLS = 66;
  localparam integer WATCHDOG = 400000;
  localparam integer RESET_CYCLES = 4;
  localparam integer JUNK_DECODE_ID = 63;
  localparam integer JUNK_ERROR_ID = 62;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1.302 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic         job_valid;
  logic [  5:0] job_id;
  logic [  7:0] job_err;
  logic [511:0] job_desc;
  logic [  7:0] abort;
  logic         rdreq_valid;
  logic         rdreq_ready;
  logic [ 63:0] rdreq_addr;
  logic [ 15:0] rdreq_beats;
  logic         rdreq_first;
  logic         rd_valid;
  logic         rd_ready;
  logic [511:0] rd_data;
  logic         rd_err;
  logic         rd_last;
  logic         cw_wr_en;
  logic         cw_wr_buf;
  logic [  6:0] cw_wr_col;
  logic [383:0] cw_wr_data;
  logic [  1:0] cw_free;
  logic         cb_valid;
  logic         cb_ready;
  logic         cb_buf;
  logic [  5:0] cb_job;
  logic [  7:0] cb_cb;
  logic         cb_first;
  logic         cb_last;
  logic         cb_bg;
  logic [  8:0] cb_zc;
  logic [ 15:0] cb_kp;
  logic [ 15:0] cb_k;
  logic [ 15:0] cb_ncb;
  logic [ 15:0] cb_e;
  logic [  3:0] cb_qm;
  logic [  1:0] cb_rv;
  logic [ 63:0] cb_out_addr;
  logic [ 31:0] cb_bit_offset;
  logic         cb_skip;
  logic         cb_end;
  logic [  7:0] cb_num_cb;
  logic [ 23:0] cb_tb_crc;
  logic         cb_in_rd_err;
  logic         idle;

  mz_enc #(
      .LANES(LANES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_jfe_job_valid_i    (job_valid),
      .mz_jfe_job_id_i       (job_id),
      .mz_jfe_job_err_i      (job_err),
      .mz_jfe_job_desc_i     (job_desc),
      .mz_jfe_abort_i        (abort),
      .mz_enc_rdreq_valid_o  (rdreq_valid),
      .mz_dma_rdreq_ready_i  (rdreq_ready),
      .mz_enc_rdreq_addr_o   (rdreq_addr),
      .mz_enc_rdreq_beats_o  (rdreq_beats),
      .mz_enc_rdreq_first_o  (rdreq_first),
      .mz_dma_rd_valid_i     (rd_valid),
      .mz_enc_rd_ready_o     (rd_ready),
      .mz_dma_rd_data_i      (rd_data),
      .mz_dma_rd_err_i       (rd_err),
      .mz_dma_rd_last_i      (rd_last),
      .mz_enc_cw_wr_en_o     (cw_wr_en),
      .mz_enc_cw_wr_buf_o    (cw_wr_buf),
      .mz_enc_cw_wr_col_o    (cw_wr_col),
      .mz_enc_cw_wr_data_o   (cw_wr_data),
      .mz_rmt_cw_free_i      (cw_free),
      .mz_enc_cb_valid_o     (cb_valid),
      .mz_rmt_cb_ready_i     (cb_ready),
      .mz_enc_cb_buf_o       (cb_buf),
      .mz_enc_cb_job_o       (cb_job),
      .mz_enc_cb_cb_o        (cb_cb),
      .mz_enc_cb_first_o     (cb_first),
      .mz_enc_cb_last_o      (cb_last),
      .mz_enc_cb_bg_o        (cb_bg),
      .mz_enc_cb_zc_o        (cb_zc),
      .mz_enc_cb_kp_o        (cb_kp),
      .mz_enc_cb_k_o         (cb_k),
      .mz_enc_cb_ncb_o       (cb_ncb),
      .mz_enc_cb_e_o         (cb_e),
      .mz_enc_cb_qm_o        (cb_qm),
      .mz_enc_cb_rv_o        (cb_rv),
      .mz_enc_cb_out_addr_o  (cb_out_addr),
      .mz_enc_cb_bit_offset_o(cb_bit_offset),
      .mz_enc_cb_skip_o      (cb_skip),
      .mz_enc_cb_end_o       (cb_end),
      .mz_enc_cb_num_cb_o    (cb_num_cb),
      .mz_enc_cb_tb_crc_o    (cb_tb_crc),
      .mz_enc_cb_in_rd_err_o (cb_in_rd_err),
      .mz_enc_idle_o         (idle)
  );

  // SCENARIO
  int lat_min;
  int lat_max;
  int rdreq_ready_pct;
  int beat_gap_pct;
  int free_min;
  int free_max;
  int cb_ready_pct;
  int jobs;
  int job_cycle[MAX_JOBS];
  int job_after[MAX_JOBS];
  int job_ident[MAX_JOBS];
  int job_abort[MAX_JOBS];
  int job_abort_on[MAX_JOBS];
  int job_err_beat[MAX_JOBS];
  int job_c[MAX_JOBS];
  bit job_cbg[MAX_JOBS];
  bit [255:0] job_sched[MAX_JOBS];  // blocks carried, from CBGTI by the suite's script
  logic [511:0] job_descriptor[MAX_JOBS];
  int exp_e[int];
  longint exp_offset[int];
  int exp_ncols[int];
  logic [23:0] exp_tb_crc[int];
  logic [383:0] exp_col[int];
  logic [511:0] mem[longint];
  bit mem_err[longint];
  int order_first[$];
  int order_second[$];
  int errors = 0;

  function automatic int cb_key(int job, int r);
    return job * 256 + r;
  endfunction

  function automatic int col_key(int job, int r, int col);
    return (job * 256 + r) * 128 + col;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    string word;
    int index;
    int r;
    int e;
    longint offset;
    int ncols;
    logic [23:0] crc;
    logic [63:0] addr;
    logic [511:0] data;
    logic [383:0] column;
    int first;
    int second;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    jobs = 0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "CFG") begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            lat_min,
            lat_max,
            rdreq_ready_pct,
            beat_gap_pct,
            free_min,
            free_max,
            cb_ready_pct
        ));
      end else if (word == "JOB") begin
        void'($fscanf(fd, "%d", index));
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %h",
            job_cycle[index],
            job_after[index],
            job_ident[index],
            job_abort[index],
            job_abort_on[index],
            job_err_beat[index],
            job_c[index],
            job_descriptor[index]
        ));
        if (index + 1 > jobs) jobs = index + 1;
      end else if (word == "MEM") begin
        void'($fscanf(fd, "%h %h", addr, data));
        mem[addr>>6] = data;
      end else if (word == "CB") begin
        void'($fscanf(fd, "%d %d %d %d %d %h", index, r, e, offset, ncols, crc));
        exp_e[cb_key(index, r)] = e;
        exp_offset[cb_key(index, r)] = offset;
        exp_ncols[index] = ncols;
        exp_tb_crc[index] = crc;
        for (int col = 0; col < ncols; col++) begin
          void'($fscanf(fd, "%h", column));
          exp_col[col_key(index, r, col)] = column;
        end
      end else if (word == "SCHED") begin
        logic [255:0] mask;
        void'($fscanf(fd, "%d %h", index, mask));
        job_cbg[index]   = 1'b1;
        job_sched[index] = mask;
      end else if (word == "ORDER") begin
        void'($fscanf(fd, "%d %d", first, second));
        order_first.push_back(first);
        order_second.push_back(second);
      end else if (word == "END") begin
        break;
      end else begin
        $fatal(1, "unparsed word %s in %s", word, path);
      end
    end
    $fclose(fd);
    // Error beats are marked in the memory model by their address.
    for (int j = 0; j < jobs; j++) begin
      if (!job_cbg[j]) job_sched[j] = '1;
      if (job_err_beat[j] >= 0) begin
        mem_err[(job_descriptor[j][127:64]>>6)+job_err_beat[j]] = 1'b1;
      end
    end
  endtask

  // JOB EVENTS
  bit posted[MAX_JOBS];
  bit started[MAX_JOBS];
  longint first_header_cycle[MAX_JOBS];
  longint post_cycle[MAX_JOBS];
  int blocks_before[MAX_JOBS];  // blocks of other jobs between a job's post and its first block
  int begun_after[MAX_JOBS];  // those of them whose first column came after the post
  bit done[MAX_JOBS];
  longint done_cycle[MAX_JOBS];
  int next_cb[MAX_JOBS];
  bit skipped[MAX_JOBS];
  bit junk_sent;

  // The index of the next header of a job from block r on: its next block carried, or its last
  // block, which ends the job without a code word when CBGTI leaves it out
  function automatic int next_header(int j, int r);
    for (int i = r; i < job_c[j]; i++) if (job_sched[j][i]) return i;
    return job_c[j] - 1;
  endfunction

  function automatic int queue_of(int j);
    return job_ident[j] >> 3;
  endfunction

  always @(posedge clk) begin
    job_valid <= 1'b0;
    if (rst_n) begin
      if (!junk_sent && cycle > RESET_CYCLES + 2) begin
        // A decode job and an encode job with a descriptor error, which the encoder ignores
        job_valid <= 1'b1;
        job_id <= (cycle[0]) ? JUNK_DECODE_ID[5:0] : JUNK_ERROR_ID[5:0];
        job_err <= (cycle[0]) ? 8'd0 : 8'd5;
        job_desc <= {$urandom, $urandom, $urandom, $urandom} & ~(512'd3 << 256) |
            (cycle[0] ? 512'd0 : (512'd1 << 256));
        if (!cycle[0]) junk_sent <= 1'b1;
      end else begin
        for (int j = 0; j < jobs; j++) begin
          if (!posted[j] && ((job_after[j] < 0 && cycle >= job_cycle[j] + RESET_CYCLES + 4) ||
              (job_after[j] >= 0 && started[job_after[j]] &&
               cycle >= first_header_cycle[job_after[j]] + job_cycle[j]))) begin
            job_valid <= 1'b1;
            job_id <= job_ident[j][5:0];
            job_err <= 8'd0;
            job_desc <= job_descriptor[j];
            posted[j] = 1'b1;
            post_cycle[j] = cycle;
            break;
          end
        end
      end
    end
  end

  // Abort before start holds the queue aborted from reset, and abort within a job raises it
  // after the first block of the job or of the job named. Both hold until the job ends.
  always @(posedge clk) begin
    if (!rst_n) begin
      abort <= 8'd0;
      for (int j = 0; j < jobs; j++) begin
        if (job_abort[j] == 1) abort[queue_of(j)] <= 1'b1;
      end
    end else begin
      for (int j = 0; j < jobs; j++) begin
        if (job_abort[j] == 2 && started[job_abort_on[j]] && !done[j]) abort[queue_of(j)] <= 1'b1;
        if (job_abort[j] != 0 && done[j]) abort[queue_of(j)] <= 1'b0;
      end
    end
  end

  // READ MEMORY
  typedef struct {
    longint addr;
    int     beats;
    longint ready;
  } read_t;
  read_t reads[$];
  int beat_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdreq_ready <= 1'b0;
      rd_valid <= 1'b0;
      beat_index = 0;
    end else begin
      if (rdreq_valid && rdreq_ready) begin
        reads.push_back('{rdreq_addr, rdreq_beats, cycle + $urandom_range(lat_max, lat_min)});
      end
      rdreq_ready <= ($urandom_range(99, 0) < rdreq_ready_pct);
      if (rd_valid && rd_ready) begin
        rd_valid <= 1'b0;
        beat_index++;
        if (beat_index == reads[0].beats) begin
          void'(reads.pop_front());
          beat_index = 0;
        end
      end
      if ((!rd_valid || rd_ready) && reads.size() > 0 && cycle >= reads[0].ready && ($urandom_range(
              99, 0
          ) >= beat_gap_pct)) begin
        longint beat;
        beat = (reads[0].addr >> 6) + beat_index;
        rd_valid <= 1'b1;
        // The memory holds the beats of every transport block and nothing else.
        if (!mem.exists(beat)) begin
          errors++;
          $error("read of beat %h outside every transport block", beat << 6);
        end
        rd_data <= mem.exists(beat) ? mem[beat] : {16{$urandom}};
        rd_err  <= mem_err.exists(beat);
        rd_last <= (beat_index + 1 == reads[0].beats);
      end
    end
  end

  // RATE MATCHER MODEL
  logic   [383:0] buffer       [       2] [128];
  bit             written      [       2] [128];
  longint         free_at      [       2];
  longint         block_start  [       2];  // first column write of the block in each buffer
  bit             any_written  [       2];
  int             data_headers [MAX_JOBS];
  longint         header_cycles[       $];

  function automatic int job_index(logic [5:0] ident);
    for (int j = 0; j < jobs; j++) begin
      if (job_ident[j] == ident) return j;
    end
    return -1;
  endfunction

  task automatic check(bit ok, string what, int j, int r);
    if (!ok) begin
      errors++;
      $error("job %0d block %0d: %s", j, r, what);
    end
  endtask

  task automatic check_header();
    int j;
    int r;
    logic [511:0] d;
    j = job_index(cb_job);
    r = cb_cb;
    if (j < 0 || !posted[j] || done[j]) begin
      check(0, $sformatf("header of unknown or finished job id %0d", cb_job), j, r);
      return;
    end
    d = job_descriptor[j];
    if (!started[j]) first_header_cycle[j] = cycle;
    if (cb_skip && cb_end) begin
      check(job_cbg[j], "end without a code word in a job without CBG", j, r);
      check(r == next_cb[j], $sformatf("end at block %0d, expected %0d", r, next_cb[j]), j, r);
      check(r == job_c[j] - 1 && !job_sched[j][r], "end at a block carried or not the last", j, r);
      check(cb_last, "end header without last", j, r);
      check(cb_first == (r == 0), "first flag of the end header", j, r);
      check(cb_num_cb == job_c[j], "C", j, r);
      check(cb_tb_crc == exp_tb_crc[j], $sformatf(
            "TB CRC %06h, expected %06h", cb_tb_crc, exp_tb_crc[j]), j, r);
      check(cb_in_rd_err == (job_err_beat[j] >= 0), "in_rd_err", j, r);
      started[j] = 1'b1;
      done[j] = 1'b1;
      done_cycle[j] = cycle;
      return;
    end
    if (cb_skip) begin
      check(job_abort[j] != 0, "skip header of a job that was not aborted", j, r);
      check(cb_last, "skip header without last", j, r);
      check(r == next_cb[j], $sformatf("skip at block %0d, expected %0d", r, next_cb[j]), j, r);
      check(cb_first == (r == 0), "first flag of skip", j, r);
      if (job_abort[j] == 1) check(r == 0, "a job aborted before it started encoded blocks", j, r);
      if (job_abort[j] == 2)
        check(r >= 1 && r < job_c[j], "abort within the job ended elsewhere", j, r);
      started[j] = 1'b1;
      skipped[j] = 1'b1;
      done[j] = 1'b1;
      done_cycle[j] = cycle;
      return;
    end
    started[j] = 1'b1;
    check(job_abort[j] != 1, "a job aborted before it started encoded a block", j, r);
    check(r == next_cb[j], $sformatf("block out of order, expected %0d", next_cb[j]), j, r);
    check(job_sched[j][r], "code word of a block that CBGTI leaves out", j, r);
    check(cb_first == (r == 0), "first flag", j, r);
    check(cb_last == (r == job_c[j] - 1), "last flag", j, r);
    check(cb_e == exp_e[cb_key(j, r)], $sformatf("E %0d, expected %0d", cb_e, exp_e[cb_key(j, r)]),
          j, r);
    check(cb_bit_offset == exp_offset[cb_key(j, r)], $sformatf(
          "bit offset %0d, expected %0d", cb_bit_offset, exp_offset[cb_key(j, r)]), j, r);
    check(cb_out_addr == d[191:128], "OUT_ADDR", j, r);
    check(cb_bg == d[258], "BG", j, r);
    check(cb_zc == d[296:288], "Zc", j, r);
    check(cb_kp == d[335:320], "K'", j, r);
    check(cb_k == d[351:336], "K", j, r);
    check(cb_ncb == d[383:368], "Ncb", j, r);
    check(cb_qm == d[451:448], "Qm", j, r);
    check(cb_rv == d[453:452], "rv", j, r);
    if (cb_last) begin
      check(cb_num_cb == job_c[j], "C", j, r);
      check(cb_tb_crc == exp_tb_crc[j], $sformatf(
            "TB CRC %06h, expected %06h", cb_tb_crc, exp_tb_crc[j]), j, r);
      check(cb_in_rd_err == (job_err_beat[j] >= 0), "in_rd_err", j, r);
    end
    for (int col = 0; col < exp_ncols[j]; col++) begin
      check(written[cb_buf][col], $sformatf("column %0d not written", col), j, r);
      // Output of a job with an input read error is undefined.
      if (job_err_beat[j] < 0) begin
        if (buffer[cb_buf][col] !== exp_col[col_key(j, r, col)]) begin
          check(0, $sformatf(
                "column %0d\n  got      %h\n  expected %h",
                col,
                buffer[cb_buf][col],
                exp_col[col_key(
                    j, r, col
                )]
                ), j, r);
        end
      end
    end
    for (int col = exp_ncols[j]; col < 128; col++) begin
      check(!written[cb_buf][col], $sformatf("column %0d beyond the code word written", col), j, r);
    end
    for (int other = 0; other < jobs; other++) begin
      if (other != j && posted[other] && !started[other]) begin
        blocks_before[other]++;
        if (block_start[cb_buf] > post_cycle[other]) begun_after[other]++;
      end
    end
    next_cb[j] = next_header(j, r + 1);
    data_headers[j]++;
    header_cycles.push_back(cycle);
    if (cb_last) begin
      done[j] = 1'b1;
      done_cycle[j] = cycle;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cw_free  <= 2'b11;
      cb_ready <= 1'b0;
      free_at[0] = -1;
      free_at[1] = -1;
    end else begin
      if (cw_wr_en) begin
        if (!cw_free[cw_wr_buf]) begin
          errors++;
          $error("column %0d written to buffer %0d, which is not free", cw_wr_col, cw_wr_buf);
        end
        if (written[cw_wr_buf][cw_wr_col]) begin
          errors++;
          $error("column %0d of buffer %0d written twice", cw_wr_col, cw_wr_buf);
        end
        if (!any_written[cw_wr_buf]) block_start[cw_wr_buf] = cycle;
        buffer[cw_wr_buf][cw_wr_col]  = cw_wr_data;
        written[cw_wr_buf][cw_wr_col] = 1'b1;
        any_written[cw_wr_buf]        = 1'b1;
      end
      if (cb_valid && cb_ready) begin
        check_header();
        if (!cb_skip) begin
          cw_free[cb_buf] <= 1'b0;
          free_at[cb_buf] = cycle + $urandom_range(free_max, free_min) + 1;
          for (int col = 0; col < 128; col++) written[cb_buf][col] = 1'b0;
          any_written[cb_buf] = 1'b0;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (free_at[b] >= 0 && cycle >= free_at[b]) begin
          cw_free[b] <= 1'b1;
          free_at[b] = -1;
        end
      end
      cb_ready <= ($urandom_range(99, 0) < cb_ready_pct);
    end
  end

  // RUN
  string vectors;
  string suite;
  bit all_done;

  initial begin
    job_valid = 1'b0;
    job_id = 6'd0;
    job_err = 8'd0;
    job_desc = 512'd0;
    rd_data = 512'd0;
    rd_err = 1'b0;
    rd_last = 1'b0;
    // The reset falls after time zero so that every flop sees its edge.
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors=FILE");
    if (!$value$plusargs("suite=%s", suite)) suite = "enc";
    load_vectors(vectors);
    for (int j = 0; j < jobs; j++) next_cb[j] = next_header(j, 0);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    forever begin
      @(posedge clk);
      all_done = 1'b1;
      for (int j = 0; j < jobs; j++) all_done &= done[j];
      if (all_done && idle) break;
      if (cycle > WATCHDOG) begin
        for (int j = 0; j < jobs; j++) begin
          if (!done[j])
            $display("job %0d not done: posted %0d, next block %0d", j, posted[j], next_cb[j]);
        end
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
    repeat (10) @(posedge clk);
    check(idle, "not idle at the end", -1, -1);
    check(cb_valid == 1'b0, "header after the last job", -1, -1);
    // Every scenario raises its aborts while blocks of the job remain.
    for (int j = 0; j < jobs; j++) begin
      check(skipped[j] == (job_abort[j] != 0),
            skipped[j] ? "ended by a skip" : "not ended by a skip", j, -1);
    end
    for (int k = 0; k < order_first.size(); k++) begin
      check(done_cycle[order_first[k]] < done_cycle[order_second[k]], $sformatf(
            "job %0d ended at %0d, after job %0d at %0d",
            order_first[k],
            done_cycle[order_first[k]],
            order_second[k],
            done_cycle[order_second[k]]
            ), order_first[k], -1);
    end
    if (suite.substr(0, 7) == "enc_rate") begin
      longint span;
      int blocks;
      real per_block;
      string perf;
      blocks = header_cycles.size();
      span = header_cycles[blocks-1] - header_cycles[1];
      per_block = real'(span) / real'(blocks - 2);
      perf = $sformatf("PERF encode BG1 Zc=384 LANES=%0d: %0.1f cycles per code block,", LANES,
                       per_block);
      perf = {perf, $sformatf(" %0.2f Gb/s of K = 8448 bits,", 8448.0 * 0.384 / per_block)};
      perf = {
        perf, $sformatf(" %0.2f Gb/s of K' - L = 8424 bits at 384 MHz", 8424.0 * 0.384 / per_block)
      };
      $display("%s", perf);
    end
    // Wait of each queue-0 job that preempted another, from its job event to its first block
    for (int j = 0; j < jobs; j++) begin
      if (queue_of(j) == 0 && job_after[j] >= 0 && job_abort[j] == 0) begin
        $display("INFO preemption: queue-0 job %0d waited %0d cycles and %0d blocks of other jobs, %0d of them begun after its job event",
                 j, first_header_cycle[j] - post_cycle[j], blocks_before[j], begun_after[j]);
        // The block already in the encoder may not have written its first column yet.
        check(begun_after[j] <= 1, $sformatf(
              "%0d blocks of other jobs begun after the job event, at most one may be",
              begun_after[j]), j, -1);
      end
    end
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "FAIL %s: %0d errors, %0d failed assertions", suite, errors, mz_check_pkg::failures);
    $display("PASS %s: %0d jobs, %0d code blocks, %0d cycles, LANES=%0d", suite, jobs,
             header_cycles.size(), cycle, LANES);
    $finish;
  end

endmodule
