module mz_enc_monitor (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp
);

  import mz_top_pkg::*;

  import "DPI-C" function int mz_dpi_cw_job_reset();
  import "DPI-C" function int mz_dpi_cw_job_desc(input int i, input int word);
  import "DPI-C" function int mz_dpi_cw_job_tb(input int offset, input int value);
  import "DPI-C" function int mz_dpi_cw_begin(input int r);
  import "DPI-C" function int mz_dpi_cw_put(input int col, input int chunk, input int value);
  import "DPI-C" function int mz_dpi_cw_syndrome();
  import "DPI-C" function int mz_dpi_cw_differences();
  import "DPI-C" function int mz_dpi_cbg_group(input int c, input int n, input int r);

  localparam int MAX_D = 66 * 384;

  // ENCODE JOBS SEEN AT THE PORTS
  // A job is known from its descriptor in the fetch read data and keyed by OUT_ADDR. Its
  // transport block is taken from the encoder input read data, and its code words from the
  // output write data.
  class watched_job;
    logic [511:0] desc;
    longint unsigned out_addr;
    longint unsigned out_bytes;
    int c;
    int next_block;
    bit done;
    byte out_data[longint unsigned];
    bit out_written[longint unsigned];
    bit model_ready;
    bit input_read;
    bit model_d[$];  // d of every block from the model, C blocks of N bits
    int scheduled[$];  // block r of each scheduled index j
    longint unsigned first_bit[$];  // output bit of f_0 of scheduled block j, then G
    bit cbg_en;
    int groups;  // M
    int cbgti;
    int written_bytes;
    bit cbg_counted;
  endclass

  typedef struct {
    watched_job job;
    longint unsigned addr;
    int beats;
  } out_burst_t;

  typedef struct {
    longint unsigned addr;
    int beat;
    int beats;
  } in_burst_t;

  watched_job jobs_by_output[longint unsigned];
  out_burst_t out_bursts[$];
  logic [511:0] early_data[$];
  logic [63:0] early_strobes[$];
  in_burst_t desc_reads[$];
  in_burst_t input_reads[$];
  logic [511:0] input_lines[longint unsigned];

  int unsigned blocks_checked;
  int unsigned blocks_failed;
  int unsigned blocks_fully_seen;  // every bit of d but the filler reached the ports
  int unsigned cbg_middle_skipped;  // code-block group cases, every scheduled block checked
  int unsigned cbg_last_skipped;
  int unsigned cbg_first_only;
  int unsigned cbg_preempt_at_skip;
  int unsigned cbg_abort_at_skip;
  bit d_bits[MAX_D];
  bit d_seen[MAX_D];

  function automatic longint unsigned field(logic [511:0] desc, int position, int width);
    return longint'(desc[position+:64]) & ((64'd1 << width) - 1);
  endfunction

  function automatic int n_of(logic [511:0] desc);
    return (field(desc, MZ_D_BG, 1) ? 50 : 66) * int'(field(desc, MZ_D_ZC, 9));
  endfunction

  function automatic int e_of(logic [511:0] desc, int r);
    return r < int'(field(desc, MZ_D_EA_COUNT, 8)) ? int'(field(desc, MZ_D_EA, 16)) :
        int'(field(desc, MZ_D_EB, 16));
  endfunction

  // Filler positions of the circular buffer, lo to hi - 1
  function automatic void filler_range(logic [511:0] desc, output int lo, output int hi);
    int zc = int'(field(desc, MZ_D_ZC, 9));
    int kp = int'(field(desc, MZ_D_KP, 16));
    int k = int'(field(desc, MZ_D_K, 16));
    lo = kp >= 2 * zc ? kp - 2 * zc : 0;
    hi = k - 2 * zc;
  endfunction

  function automatic int k0_of(logic [511:0] desc);
    int bg2 = int'(field(desc, MZ_D_BG, 1));
    int rv = int'(field(desc, MZ_D_RV, 2));
    int zc = int'(field(desc, MZ_D_ZC, 9));
    int ncb = int'(field(desc, MZ_D_NCB, 16));
    int a[2][3] = '{'{17, 33, 56}, '{13, 25, 43}};
    if (rv == 0) return 0;
    return int'((longint'(a[bg2][rv-1]) * ncb) / n_of(desc)) * zc;
  endfunction

  function automatic byte input_byte(longint unsigned addr, ref bit missing);
    longint unsigned line = addr >> 6;
    if (!input_lines.exists(line)) begin
      missing = 1;
      return 0;
    end
    return input_lines[line][8*addr[5:0]+:8];
  endfunction

  // The job's transport block, as read at the port, to the model's code-word functions
  function automatic bit load_model_job(watched_job job);
    bit missing = 0;
    longint unsigned in_addr = field(job.desc, MZ_D_IN_ADDR, 64);
    void'(mz_dpi_cw_job_reset());
    for (int i = 0; i < 16; i++) void'(mz_dpi_cw_job_desc(i, job.desc[32*i+:32]));
    for (int i = 0; i < int'(field(job.desc, MZ_D_TBS, 24)) / 8; i++)
    void'(mz_dpi_cw_job_tb(i, input_byte(in_addr + i, missing)));
    return !missing;
  endfunction

  // Bits of d that this job does not transmit come from the model. The model encodes the job
  // once more with Ncb = N, rv 0, Qm 1 and E = N less the filler of d, so that its output is d of
  // every block in position order with the filler left out.
  function automatic bit model_codewords(watched_job job);
    logic [511:0] desc = job.desc;
    int n = n_of(desc);
    int lo;
    int hi;
    int e;
    bit missing = 0;
    longint unsigned in_addr = field(desc, MZ_D_IN_ADDR, 64);
    int status;
    filler_range(desc, lo, hi);
    e = n - (hi > lo ? hi - lo : 0);
    desc[MZ_D_NCB+:16] = 16'(n);
    desc[MZ_D_CBG_EN] = 1'b0;
    desc[MZ_D_RV+:2] = 2'd0;
    desc[MZ_D_QM+:4] = 4'd1;
    desc[MZ_D_EA_COUNT+:8] = 8'(job.c);
    desc[MZ_D_EA+:16] = 16'(e);
    desc[MZ_D_EB+:16] = 16'(e);
    void'(mz_dpi_enc_reset());
    for (int i = 0; i < 16; i++) void'(mz_dpi_enc_set_desc(i, desc[32*i+:32]));
    void'(mz_dpi_enc_set_ring(0, 0));
    for (int i = 0; i < int'(field(desc, MZ_D_TBS, 24)) / 8; i++)
    void'(mz_dpi_enc_set_tb(i, input_byte(in_addr + i, missing)));
    status = mz_dpi_enc_run();
    if (missing || status < 0 || mz_dpi_enc_desc_err() != 0 || mz_dpi_enc_g() != job.c * e) return 0;
    job.model_d.delete();
    for (int r = 0; r < job.c; r++) begin
      int t = 0;
      for (int k = 0; k < n; k++) begin
        if (k >= lo && k < hi) job.model_d.push_back(1'b0);
        else begin
          int bit_index = r * e + t;
          job.model_d.push_back(1'((mz_dpi_enc_out_byte(bit_index / 8) >> (bit_index % 8)) & 1));
          t++;
        end
      end
    end
    job.model_ready = 1;
    return 1;
  endfunction

  // Block r from the output bits: de-interleave, walk the circular buffer from k0 past the
  // filler, fill the untransmitted bits of d from the model, and take the syndrome over every row
  function automatic void check_block(watched_job job, int r, int e, longint unsigned first_bit);
    logic [511:0] desc = job.desc;
    int qm = int'(field(desc, MZ_D_QM, 4));
    int zc = int'(field(desc, MZ_D_ZC, 9));
    int ncb = int'(field(desc, MZ_D_NCB, 16));
    int n = n_of(desc);
    int cols = n / zc;
    int lo;
    int hi;
    int k;
    int seen = 0;
    int conflicts = 0;
    int unsatisfied;
    int differences;
    bit f_bits[$];
    bit e_bits[$];
    string where = $sformatf("block %0d of the encode job with OUT_ADDR %h", r, job.out_addr);
    blocks_failed++;
    filler_range(desc, lo, hi);
    if (!job.model_ready && !model_codewords(job)) begin
      fail($sformatf("encoder monitor: %s: the model refused the job, or its input was not read",
                     where));
      return;
    end
    for (int i = 0; i < e; i++) begin
      longint unsigned bit_index = first_bit + i;
      f_bits.push_back(job.out_data[bit_index/8][bit_index%8]);
    end
    for (int i = 0; i < e; i++) e_bits.push_back(1'b0);
    for (int i = 0; i < qm; i++)
    for (int j = 0; j < e / qm; j++) e_bits[i*(e/qm)+j] = f_bits[i+j*qm];
    for (int i = 0; i < n; i++) d_seen[i] = 0;
    k = k0_of(desc);
    for (int t = 0; t < e; t++) begin
      for (int step = 0; step < ncb && k >= lo && k < hi; step++) k = (k + 1) % ncb;
      if (d_seen[k] && d_bits[k] != e_bits[t]) conflicts++;
      if (!d_seen[k]) seen++;
      d_bits[k] = e_bits[t];
      d_seen[k] = 1;
      k = (k + 1) % ncb;
    end
    for (int i = 0; i < n; i++) if (!d_seen[i]) d_bits[i] = job.model_d[r*n+i];
    if (seen == n - (hi > lo ? hi - lo : 0)) blocks_fully_seen++;

    if (!load_model_job(job) || mz_dpi_cw_begin(r) != 0) begin
      fail($sformatf("encoder monitor: %s: no model code word", where));
      return;
    end
    for (int c = 0; c < cols; c++)
    for (int chunk = 0; 32 * chunk < zc; chunk++) begin
      bit [31:0] value = '0;
      for (int b = 0; b < 32 && 32 * chunk + b < zc; b++) value[b] = d_bits[c*zc+32*chunk+b];
      void'(mz_dpi_cw_put(c, chunk, value));
    end
    unsatisfied = mz_dpi_cw_syndrome();
    differences = mz_dpi_cw_differences();
    blocks_checked++;
    mz_host::enc_blocks_checked++;
    if (unsatisfied != 0 || differences != 0 || conflicts != 0) begin
      fail($sformatf(
           "encoder monitor: %s: %0d unsatisfied checks, %0d transmitted bits of d differ from the model, %0d repeated bits differ, %0d of %0d bits of d seen",
           where, unsatisfied, differences, conflicts, seen, n));
      return;
    end
    blocks_failed--;
  endfunction

  function automatic bit input_complete(watched_job job);
    longint unsigned in_addr = field(job.desc, MZ_D_IN_ADDR, 64);
    longint unsigned bytes = field(job.desc, MZ_D_TBS, 24) / 8;
    if (job.input_read) return 1;
    for (longint unsigned line = in_addr >> 6; line <= (in_addr + bytes - 1) >> 6; line++)
    if (!input_lines.exists(line)) return 0;
    job.input_read = 1;
    return 1;
  endfunction

  // Blocks whose output bytes have all been written, in the order of their scheduled index j. The
  // model needs the whole transport block, which the encoder reads ahead of its output only in
  // part, so the blocks wait until the last input beat has been read.
  function automatic void check_ready_blocks(watched_job job);
    if (!input_complete(job)) return;
    while (job.next_block < job.scheduled.size()) begin
      longint unsigned first_bit = job.first_bit[job.next_block];
      longint unsigned last_byte = (job.first_bit[job.next_block+1] - 1) / 8;
      for (longint unsigned i = first_bit / 8; i <= last_byte; i++)
      if (!job.out_written.exists(i)) return;
      check_block(job, job.scheduled[job.next_block], e_of(job.desc, job.next_block), first_bit);
      job.next_block++;
    end
    if (job.cbg_en && !job.cbg_counted) begin
      job.cbg_counted = 1;
      count_cbg_case(job);
    end
  endfunction

  // CODE-BLOCK GROUP CASES
  function automatic bit group_carried(watched_job job, int m);
    return m >= 0 && m < job.groups && job.cbgti[m];
  endfunction

  function automatic void count_cbg_case(watched_job job);
    bit below = 0;
    bit middle = 0;
    for (int m = 0; m < job.groups; m++) begin
      bit above = 0;
      for (int k = m + 1; k < job.groups; k++) above |= group_carried(job, k);
      if (!group_carried(job, m) && below && above) middle = 1;
      below |= group_carried(job, m);
    end
    if (middle) cbg_middle_skipped++;
    if (job.groups > 1 && !group_carried(job, job.groups - 1)) cbg_last_skipped++;
    if (job.groups > 1 && job.cbgti == 1) cbg_first_only++;
  endfunction

  // Scheduled index j whose output ends where the job's written bytes end, with a block that is
  // not scheduled after it; -2 when there is none. j = -1 is the start of the output ahead of a
  // first block that is not scheduled. The beat that holds the end of block j may be held back
  // to be merged with block j + 1, or written in full and written again, so the written bytes
  // may end anywhere in that beat.
  function automatic int skip_boundary(watched_job job);
    for (int j = -1; j < job.scheduled.size(); j++) begin
      longint unsigned end_bit = j < 0 ? 0 : job.first_bit[j+1];
      int next_r = j < 0 ? 0 : job.scheduled[j] + 1;
      bit next_skipped = next_r < job.c &&
          (j + 1 >= job.scheduled.size() || job.scheduled[j+1] != next_r);
      longint unsigned end_byte = (end_bit + 7) / 8;
      if (next_skipped && job.written_bytes >= end_byte / 64 * 64 &&
          job.written_bytes <= (end_byte + 63) / 64 * 64)
        return j;
    end
    return -2;
  endfunction

  // PORT ACTIVITY
  function automatic void take_descriptor(logic [511:0] desc);
    watched_job job;
    longint unsigned g = 0;
    int n;
    if (field(desc, MZ_D_OP, 2) != 1) return;
    job = new();
    job.desc = desc;
    job.out_addr = field(desc, MZ_D_OUT_ADDR, 64);
    job.c = int'(field(desc, MZ_D_C, 8));
    job.cbg_en = desc[MZ_D_CBG_EN];
    n = int'(field(desc, MZ_D_CBG_MAX, 4));
    job.cbgti = int'(field(desc, MZ_D_CBGTI, 8));
    job.groups = n < job.c ? n : job.c;
    for (int r = 0; r < job.c; r++) begin
      int m = job.cbg_en ? mz_dpi_cbg_group(job.c, n, r) : 0;
      if (!job.cbg_en || group_carried(job, m)) job.scheduled.push_back(r);
    end
    foreach (job.scheduled[j]) begin
      job.first_bit.push_back(g);
      g += e_of(desc, j);
    end
    job.first_bit.push_back(g);
    job.out_bytes = (g + 7) / 8;
    job.next_block = 0;
    job.model_ready = 0;
    job.input_read = 0;
    jobs_by_output[job.out_addr] = job;
  endfunction

  function automatic watched_job output_job(longint unsigned addr);
    foreach (jobs_by_output[base])
    if (addr >= base && addr < base + jobs_by_output[base].out_bytes) return jobs_by_output[base];
    return null;
  endfunction

  // W beats are matched to their AW in order, and a beat may come before its address
  function automatic void take_write_beat(logic [511:0] data, logic [63:0] strobe);
    watched_job job = out_bursts[0].job;
    if (job != null) begin
      for (int b = 0; b < 64; b++) begin
        longint unsigned offset = out_bursts[0].addr + b - job.out_addr;
        if (strobe[b] === 1'b1 && offset < job.out_bytes) begin
          if (!job.out_written.exists(offset)) job.written_bytes++;
          job.out_data[offset] = data[8*b+:8];
          job.out_written[offset] = 1;
        end
      end
      note_preemption(job);
      check_ready_blocks(job);
    end
    out_bursts[0].addr += 64;
    out_bursts[0].beats--;
    if (out_bursts[0].beats == 0) void'(out_bursts.pop_front());
  endfunction

  // A queue-0 job's output that starts and ends while a job of another queue stands at one
  // boundary with a block that is not scheduled after it
  watched_job preempt_job;
  watched_job preempted[$];
  int preempted_at[$];

  function automatic bit queue0_job(watched_job job);
    return mz_host::enc_by_output.exists(job.out_addr) &&
        mz_host::enc_by_output[job.out_addr].queue == 0;
  endfunction

  function automatic void note_preemption(watched_job job);
    if (!queue0_job(job)) return;
    if (preempt_job != job) begin
      preempt_job = job;
      preempted.delete();
      preempted_at.delete();
      foreach (jobs_by_output[base]) begin
        watched_job other = jobs_by_output[base];
        if (other == job || queue0_job(other) || other.written_bytes == 0 ||
            other.written_bytes == other.out_bytes)
          continue;
        preempted.push_back(other);
        preempted_at.push_back(skip_boundary(other));
      end
    end
    if (job.written_bytes != job.out_bytes) return;
    foreach (preempted[i])
    if (preempted_at[i] > -2 && skip_boundary(preempted[i]) == preempted_at[i])
      cbg_preempt_at_skip++;
    preempted.delete();
  endfunction

  // Aborted jobs, from the records the host has read
  function automatic void count_aborts();
    foreach (jobs_by_output[base]) begin
      watched_job job = jobs_by_output[base];
      mz_job seen;
      if (!job.cbg_en || !mz_host::enc_by_output.exists(base)) continue;
      seen = mz_host::enc_by_output[base];
      if (seen.done && seen.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_ABORTED && skip_boundary(job) > -2)
        cbg_abort_at_skip++;
    end
  endfunction

  function automatic void clear_state();
    early_data.delete();
    early_strobes.delete();
    out_bursts.delete();
    desc_reads.delete();
    input_reads.delete();
  endfunction

  initial clear_state();

  always @(posedge clk) begin
    if (!rst_n) clear_state();
    else begin
      // Read data of descriptor fetches and encoder input
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
        if (m_axi_rid == MZ_RID_DESC && desc_reads.size() != 0) begin
          if (m_axi_rresp == 2'b00) take_descriptor(m_axi_rdata);
          desc_reads[0].beat++;
          if (desc_reads[0].beat == desc_reads[0].beats) void'(desc_reads.pop_front());
        end
        if (m_axi_rid == MZ_RID_ENC && input_reads.size() != 0) begin
          input_lines[(input_reads[0].addr>>6)+input_reads[0].beat] = m_axi_rdata;
          input_reads[0].beat++;
          if (input_reads[0].beat == input_reads[0].beats) void'(input_reads.pop_front());
        end
      end
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        in_burst_t burst;
        burst.addr = m_axi_araddr;
        burst.beat = 0;
        burst.beats = int'(m_axi_arlen) + 1;
        if (m_axi_arid == MZ_RID_DESC) desc_reads.push_back(burst);
        if (m_axi_arid == MZ_RID_ENC) input_reads.push_back(burst);
      end

      // Encoder output writes
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        out_burst_t burst;
        burst.job = output_job(m_axi_awaddr);
        burst.addr = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        out_bursts.push_back(burst);
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
        early_data.push_back(m_axi_wdata);
        early_strobes.push_back(m_axi_wstrb);
      end
      while (out_bursts.size() != 0 && early_data.size() != 0)
        take_write_beat(early_data.pop_front(), early_strobes.pop_front());
    end
  end

  final begin
    $display("encoder monitor: %0d code words checked at the ports, %0d with every bit of d seen, %0d failed",
             blocks_checked, blocks_fully_seen, blocks_failed);
    count_aborts();
    $display("COVER enc_cbg_middle_skipped %0d", cbg_middle_skipped);
    $display("COVER enc_cbg_last_skipped %0d", cbg_last_skipped);
    $display("COVER enc_cbg_first_only %0d", cbg_first_only);
    $display("COVER enc_cbg_preempt_at_skip %0d", cbg_preempt_at_skip);
    $display("COVER enc_cbg_abort_at_skip %0d", cbg_abort_at_skip);
  end

endmodule

// Encoder column probe. At RTL it also takes the syndrome of every column the encoder writes,
// the untransmitted ones included, and records the code-block headers and job events for the
// preemption test. It reads signals inside the block, so it is bound only at RTL.
module mz_enc_column_probe (
    input logic         clk,
    input logic         rst_n,
    input logic         cw_wr_en,
    input logic         cw_buf,
    input logic [  6:0] cw_col,
    input logic [383:0] cw_data,
    input logic [  1:0] cw_free,
    input logic         cb_valid,
    input logic         cb_ready,
    input logic         cb_buf,
    input logic [  5:0] cb_job,
    input logic [  7:0] cb_cb,
    input logic         cb_bg,
    input logic [  8:0] cb_zc,
    input logic [ 63:0] cb_out_addr,
    input logic         cb_skip,
    input logic         job_valid,
    input logic [  7:0] job_err,
    input logic [511:0] job_desc
);

  import mz_top_pkg::*;

  import "DPI-C" function int mz_dpi_cw_job_reset();
  import "DPI-C" function int mz_dpi_cw_job_desc(input int i, input int word);
  import "DPI-C" function int mz_dpi_cw_job_tb(input int offset, input int value);
  import "DPI-C" function int mz_dpi_cw_begin(input int r);
  import "DPI-C" function int mz_dpi_cw_put(input int col, input int chunk, input int value);
  import "DPI-C" function int mz_dpi_cw_syndrome();
  import "DPI-C" function int mz_dpi_cw_differences();

  localparam int BUFFERS = 2;
  localparam int MAX_COLS = 128;

  logic [383:0] columns[BUFFERS][MAX_COLS];
  bit written[BUFFERS][MAX_COLS];
  longint unsigned first_write[BUFFERS];

  int unsigned blocks_failed;
  int unsigned columns_written;
  int unsigned blocks_checked;
  int unsigned skips_seen;

  function automatic void clear_buffer(int b);
    for (int c = 0; c < MAX_COLS; c++) written[b][c] = 0;
    first_write[b] = 0;
  endfunction

  // The buffer holds the columns of d. The punctured columns come from the model's code word of
  // the job's block, found by the job's output address.
  function automatic void check_block(int b, int bg, int zc, longint unsigned out_addr, int job_id,
                                      int cb);
    mz_job job;
    int cols = bg ? 50 : 66;
    int missing = 0;
    int high_bits = 0;
    int unsatisfied;
    int differences;
    string where = $sformatf("job id %0d block %0d (buffer %0d, BG%0d, Zc %0d)", job_id, cb, b,
                             bg + 1, zc);
    blocks_failed++;
    if (!mz_host::enc_by_output.exists(out_addr)) begin
      fail($sformatf("encoder column probe: %s with OUT_ADDR %h of no encode job", where, out_addr));
      return;
    end
    job = mz_host::enc_by_output[out_addr];
    void'(mz_dpi_cw_job_reset());
    for (int i = 0; i < 16; i++) void'(mz_dpi_cw_job_desc(i, job.desc[32*i+:32]));
    for (int i = 0; i < job.tbs() / 8; i++) void'(mz_dpi_cw_job_tb(i, job.tb_in[i]));
    if (mz_dpi_cw_begin(cb) != 0 || bg != job.field(MZ_D_BG, 1) || zc != job.field(MZ_D_ZC, 9))
    begin
      fail($sformatf("encoder column probe: %s does not match %s", where, job.describe()));
      return;
    end
    for (int c = 0; c < cols; c++) begin
      if (!written[b][c]) missing++;
      if ((columns[b][c] >> zc) != 0) high_bits++;
      for (int chunk = 0; 32 * chunk < zc; chunk++)
      void'(mz_dpi_cw_put(c, chunk, columns[b][c][32*chunk+:32]));
    end
    unsatisfied = mz_dpi_cw_syndrome();
    differences = mz_dpi_cw_differences();
    blocks_checked++;
    if (missing != 0 || high_bits != 0 || unsatisfied != 0 || differences != 0) begin
      fail($sformatf(
           "encoder column probe: %s of %s: %0d unsatisfied checks, %0d bits of d differ from the model, %0d of %0d columns not written, %0d columns with bits at or above Zc",
           where, job.describe(), unsatisfied, differences, missing, cols, high_bits));
      return;
    end
    blocks_failed--;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) clear_buffer(b);
    end else begin
      if (cw_wr_en === 1'b1) begin
        if (cw_free[cw_buf] !== 1'b1)
          fail($sformatf("encoder column probe: column %0d written into buffer %0d while it is not free",
                         cw_col, cw_buf));
        if (first_write[cw_buf] == 0) first_write[cw_buf] = cycle;
        columns[cw_buf][cw_col] = cw_data;
        written[cw_buf][cw_col] = 1;
        columns_written++;
      end
      if (cb_valid === 1'b1 && cb_ready === 1'b1) begin
        mz_host::enc_header_job.push_back(cb_job);
        mz_host::enc_header_cb.push_back(cb_cb);
        mz_host::enc_header_cycle.push_back(cycle);
        mz_host::enc_header_start.push_back(cb_skip === 1'b1 ? 0 : first_write[cb_buf]);
        if (cb_skip === 1'b1) skips_seen++;
        else begin
          check_block(cb_buf, cb_bg, cb_zc, cb_out_addr, cb_job, cb_cb);
          clear_buffer(cb_buf);
        end
      end
      if (job_valid === 1'b1 && job_err === 8'd0 && job_desc[MZ_D_OP+:2] == 2'd1)
        mz_host::enc_job_event[job_desc[MZ_D_OUT_ADDR+:64]] = cycle;
    end
  end

  final
    $display("encoder column probe: %0d code words checked in the block, %0d failed", blocks_checked,
             blocks_failed);

endmodule

// A misspelt signal would otherwise become an implicit net that never toggles
`default_nettype none
bind mz_ldpc_top mz_enc_monitor u_enc_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp)
);

`ifndef MZ_GLS
bind mz_ldpc_top mz_enc_column_probe u_enc_column_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .cw_wr_en   (mz_enc_cw_wr_en),
    .cw_buf     (mz_enc_cw_wr_buf),
    .cw_col     (mz_enc_cw_wr_col),
    .cw_data    (mz_enc_cw_wr_data),
    .cw_free    (mz_rmt_cw_free),
    .cb_valid   (mz_enc_cb_valid),
    .cb_ready   (mz_rmt_cb_ready),
    .cb_buf     (mz_enc_cb_buf),
    .cb_job     (mz_enc_cb_job),
    .cb_cb      (mz_enc_cb_cb),
    .cb_bg      (mz_enc_cb_bg),
    .cb_zc      (mz_enc_cb_zc),
    .cb_out_addr(mz_enc_cb_out_addr),
    .cb_skip    (mz_enc_cb_skip),
    .job_valid  (mz_jfe_job_valid),
    .job_err    (mz_jfe_job_err),
    .job_desc   (mz_jfe_job_desc)
);
`endif
`default_nettype wire
