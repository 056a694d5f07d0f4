module mz_enc_monitor (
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
    input logic         cb_skip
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

  int unsigned blocks_failed;
  int unsigned columns_written;
  int unsigned skips_seen;

  function automatic void clear_buffer(int b);
    for (int c = 0; c < MAX_COLS; c++) written[b][c] = 0;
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
      fail($sformatf("encoder monitor: %s with OUT_ADDR %h of no encode job", where, out_addr));
      return;
    end
    job = mz_host::enc_by_output[out_addr];
    void'(mz_dpi_cw_job_reset());
    for (int i = 0; i < 16; i++) void'(mz_dpi_cw_job_desc(i, job.desc[32*i+:32]));
    for (int i = 0; i < job.tbs() / 8; i++) void'(mz_dpi_cw_job_tb(i, job.tb_in[i]));
    if (mz_dpi_cw_begin(cb) != 0 || bg != job.field(MZ_D_BG, 1) || zc != job.field(MZ_D_ZC, 9))
    begin
      fail($sformatf("encoder monitor: %s does not match %s", where, job.describe()));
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
    mz_host::enc_blocks_checked++;
    if (missing != 0 || high_bits != 0 || unsatisfied != 0 || differences != 0) begin
      fail($sformatf(
           "encoder monitor: %s of %s: %0d unsatisfied checks, %0d bits of d differ from the model, %0d of %0d columns not written, %0d columns with bits at or above Zc",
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
          fail($sformatf("encoder monitor: column %0d written into buffer %0d while it is not free",
                         cw_col, cw_buf));
        columns[cw_buf][cw_col] = cw_data;
        written[cw_buf][cw_col] = 1;
        columns_written++;
      end
      if (cb_valid === 1'b1 && cb_ready === 1'b1) begin
        mz_host::enc_header_job.push_back(cb_job);
        mz_host::enc_header_cb.push_back(cb_cb);
        mz_host::enc_header_cycle.push_back(cycle);
        if (cb_skip === 1'b1) skips_seen++;
        else begin
          check_block(cb_buf, cb_bg, cb_zc, cb_out_addr, cb_job, cb_cb);
          clear_buffer(cb_buf);
        end
      end
    end
  end

endmodule

// A misspelt signal would otherwise become an implicit net that never toggles
`default_nettype none
bind mz_ldpc_top mz_enc_monitor u_enc_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .cw_wr_en   (mz_enc_cw_wr_en),
    .cw_buf     (mz_enc_cw_buf),
    .cw_col     (mz_enc_cw_col),
    .cw_data    (mz_enc_cw_data),
    .cw_free    (mz_rmt_cw_free),
    .cb_valid   (mz_enc_cb_valid),
    .cb_ready   (mz_rmt_cb_ready),
    .cb_buf     (mz_enc_cb_buf),
    .cb_job     (mz_enc_cb_job),
    .cb_cb      (mz_enc_cb_cb),
    .cb_bg      (mz_enc_cb_bg),
    .cb_zc      (mz_enc_cb_zc),
    .cb_out_addr(mz_enc_cb_out_addr),
    .cb_skip    (mz_enc_cb_skip)
);
`default_nettype wire
