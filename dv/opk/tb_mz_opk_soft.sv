// Testbench of the soft-output order of mz_opk: status records against SOR done pulses.
module tb_mz_opk_soft;

`include "mz_defs.vh"

  localparam int ENGINES = 4;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [       ENGINES-1:0] hb_valid = '0;
  logic [       ENGINES-1:0] hb_ready;
  logic [   ENGINES*128-1:0] hb_data = '0;
  logic [     ENGINES*8-1:0] hb_nbits = '0;
  logic [       ENGINES-1:0] hb_last = '0;
  logic [       ENGINES-1:0] res_valid = '0;
  logic [       ENGINES-1:0] res_ready;
  logic [       ENGINES-1:0] res_pass = '0;
  logic [     ENGINES*8-1:0] res_iter = '0;
  logic [    ENGINES*24-1:0] res_crc = '0;
  logic [     ENGINES*6-1:0] eng_job = '0;
  logic [     ENGINES*8-1:0] eng_cb = '0;
  logic [ENGINES*MZ_CBP_W-1:0] eng_prm = '0;
  logic [       ENGINES-1:0] sor_done = '0;
  logic                      wb_valid = 1'b0;
  logic [               5:0] wb_job = '0;
  logic [               7:0] wb_cb = '0;
  logic                      cbw_valid;
  logic [               5:0] cbw_job;
  logic [               7:0] cbw_cb;
  logic                      cbw_pass;
  logic [               7:0] cbw_iter;
  logic                      cbw_fallback_unused;
  logic                      cbw_aborted;
  logic [              23:0] cbw_tbcrc;
  logic                      werr_valid_unused;
  logic [               5:0] werr_job_unused;
  logic                      cpl_ready_unused;
  logic                      done_valid_unused;
  logic [               2:0] done_queue_unused;
  logic                      done_err_unused;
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
  logic                      idle;

  mz_opk #(
      .NUM_ENGINES(ENGINES)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_opk_hb_valid_i       (hb_valid),
      .mz_opk_hb_ready_o       (hb_ready),
      .mz_opk_hb_data_i        (hb_data),
      .mz_opk_hb_nbits_i       (hb_nbits),
      .mz_opk_hb_last_i        (hb_last),
      .mz_opk_res_valid_i      (res_valid),
      .mz_opk_res_ready_o      (res_ready),
      .mz_opk_res_pass_i       (res_pass),
      .mz_opk_res_crc_ok_i     (res_pass),
      .mz_opk_res_syn_zero_i   (res_pass),
      .mz_opk_res_fallback_i   ('0),
      .mz_opk_res_aborted_i    ('0),
      .mz_opk_res_iter_i       (res_iter),
      .mz_opk_res_ed_iter_i    ('0),
      .mz_opk_res_crc_i        (res_crc),
      .mz_opk_res_app_writes_i ('0),
      .mz_opk_res_decided_sum_i('0),
      .mz_opk_eng_job_i        (eng_job),
      .mz_opk_eng_cb_i         (eng_cb),
      .mz_opk_eng_prm_i        (eng_prm),
      .mz_opk_sor_done_i       (sor_done),
      .mz_opk_wb_valid_i       (wb_valid),
      .mz_opk_wb_job_i         (wb_job),
      .mz_opk_wb_cb_i          (wb_cb),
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
      .mz_opk_cbw_fallback_o   (cbw_fallback_unused),
      .mz_opk_cbw_aborted_o    (cbw_aborted),
      .mz_opk_cbw_tbcrc_o      (cbw_tbcrc),
      .mz_opk_werr_valid_o     (werr_valid_unused),
      .mz_opk_werr_job_o       (werr_job_unused),
      .mz_opk_cpl_valid_i      (1'b0),
      .mz_opk_cpl_ready_o      (cpl_ready_unused),
      .mz_opk_cpl_addr_i       (64'd0),
      .mz_opk_cpl_queue_i      (3'd0),
      .mz_opk_cpl_job_i        (6'd0),
      .mz_opk_cpl_rec_i        (512'd0),
      .mz_opk_cpl_ctx_i        ({MZ_XW_W{1'b0}}),
      .mz_opk_cpl_done_valid_o (done_valid_unused),
      .mz_opk_cpl_done_queue_o (done_queue_unused),
      .mz_opk_cpl_done_err_o   (done_err_unused),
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
      .mz_opk_wrrsp_valid_i    (1'b0),
      .mz_opk_wrrsp_tag_i      (16'd0),
      .mz_opk_wrrsp_err_i      (1'b0),
      .mz_opk_enc_wrrsp_valid_i(1'b0),
      .mz_opk_sor_wrrsp_valid_i(1'b0),
      .mz_opk_idle_o           (idle)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned blocks_done = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_mz_opk_soft: %s", what);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // BLOCK
  // One code block of C = 1 on one engine. Its hard bits fill whole beats from an aligned
  // address, so every byte written is one byte of the engine's chunks in order.
  class block_c;
    int unsigned     engine;
    logic [5:0]      job;
    logic [7:0]      cb;
    bit              soft_en;
    int unsigned     chunks;
    int unsigned     gap;        // idle cycles between chunks
    logic [63:0]     out_addr;
    logic [63:0]     cbs_addr;
    logic [127:0]    data[$];
    bit              pass;
    logic [7:0]      iter;
    logic [23:0]     crc;
    int unsigned     done_cycle;  // SOR done pulse, 0 before it
    int unsigned     status_cycle;

    function new(int unsigned engine_in, logic [5:0] job_in, bit soft_en_in, int unsigned chunks_in,
                 int unsigned gap_in);
      engine   = engine_in;
      job      = job_in;
      cb       = 8'($urandom_range(0, 200));
      soft_en  = soft_en_in;
      chunks   = chunks_in;
      gap      = gap_in;
      out_addr = {26'($urandom_range(1, 200)), $urandom(), 6'd0};
      cbs_addr = {26'($urandom_range(1, 200)), $urandom(), 2'($urandom_range(0, 3)), 4'd0};
      for (int chunk = 0; chunk < chunks; chunk++) begin
        data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      end
      pass = $urandom_range(0, 1);
      iter = 8'($urandom_range(1, 30));
      crc  = 24'($urandom());
    endfunction
  endclass

  block_c blocks[$];

  // ENGINE STUB
  // The write-back event comes ahead of the block. The engine then offers its hard bits and its
  // result, which it holds until taken.
  task automatic send_writeback(block_c block);
    wb_valid <= 1'b1;
    wb_job   <= block.job;
    wb_cb    <= block.cb;
    @(posedge clk);
    wb_valid <= 1'b0;
  endtask

  task automatic run_engine(block_c block);
    int unsigned   e = block.engine;
    logic [MZ_CBP_W-1:0] prm = '0;
    prm[MZ_P_JOB+:6]          = block.job;
    prm[MZ_P_CB+:8]           = block.cb;
    prm[MZ_P_C+:8]            = 8'd1;
    prm[MZ_P_TB_CRC_SEL+:2]   = MZ_CRC_24A;
    prm[MZ_P_PAYLOAD_BITS+:16] = 16'(128 * block.chunks);
    prm[MZ_P_SEG_BITS+:16]    = 16'(128 * block.chunks);
    prm[MZ_P_OUT_ADDR+:64]    = block.out_addr;
    prm[MZ_P_CBS_ADDR+:64]    = block.cbs_addr;
    prm[MZ_P_SOFT_EN]         = block.soft_en;
    eng_prm[e*MZ_CBP_W+:MZ_CBP_W] <= prm;
    eng_job[e*6+:6]           <= block.job;
    eng_cb[e*8+:8]            <= block.cb;
    res_pass[e]               <= block.pass;
    res_iter[e*8+:8]          <= block.iter;
    res_crc[e*24+:24]         <= block.crc;
    @(posedge clk);

    for (int chunk = 0; chunk < block.chunks; chunk++) begin
      hb_valid[e]           <= 1'b1;
      hb_data[e*128+:128]   <= block.data[chunk];
      hb_nbits[e*8+:8]      <= 8'd128;
      hb_last[e]            <= (chunk == block.chunks - 1);
      @(posedge clk);
      while (!hb_ready[e]) @(posedge clk);
      hb_valid[e] <= 1'b0;
      repeat (block.gap) @(posedge clk);
    end

    res_valid[e] <= 1'b1;
    @(posedge clk);
    while (!res_ready[e]) @(posedge clk);
    res_valid[e] <= 1'b0;
    check(!block.soft_en || block.done_cycle != 0, $sformatf(
          "engine %0d: result of a soft block taken before its SOR done", e));
  endtask

  // SOR STUB
  task automatic pulse_done(block_c block);
    sor_done[block.engine] <= 1'b1;
    @(posedge clk);
    sor_done[block.engine] <= 1'b0;
    block.done_cycle = cycle;
  endtask

  // MEMORY SIDE
  // Requests and beats are checked against the block of the job in the tag.
  logic [63:0] request_addr_q;
  logic [15:0] request_tag_q;
  int unsigned beat_q;

  function automatic int find_block(logic [5:0] job);
    foreach (blocks[index]) if (blocks[index].job == job) return index;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wrreq_ready <= 1'b0;
      wr_ready    <= 1'b0;
      beat_q      <= 0;
    end else begin
      if (wrreq_valid && wrreq_ready) begin
        request_addr_q <= wrreq_addr;
        request_tag_q  <= wrreq_tag;
        beat_q         <= 0;
        if (wrreq_tag[15:14] == 2'd1) begin
          automatic int index = find_block(wrreq_tag[5:0]);
          check(index >= 0, $sformatf("status request of unknown job %0o", wrreq_tag[5:0]));
          if (index >= 0) begin
            automatic block_c block = blocks[index];
            block.status_cycle = cycle;
            check(!block.soft_en || block.done_cycle != 0, $sformatf(
                  "job %0o: CB status record requested before the block's SOR done", block.job));
            check(wrreq_addr == {block.cbs_addr[63:6], 6'd0} && wrreq_beats == 16'd1,
                  $sformatf("job %0o: status request at %h", block.job, wrreq_addr));
          end
        end
      end

      if (wr_valid && wr_ready) begin
        automatic int index = find_block(request_tag_q[5:0]);
        beat_q <= beat_q + 1;
        check(index >= 0, $sformatf("write beat of unknown job %0o", request_tag_q[5:0]));
        if (index >= 0) begin
          automatic block_c block = blocks[index];
          if (request_tag_q[15:14] == 2'd0) begin
            for (int lane = 0; lane < 4; lane++) begin
              check(wr_data[128*lane+:128] == block.data[4*beat_q+lane], $sformatf(
                    "job %0o: hard bits of beat %0d lane %0d", block.job, beat_q, lane));
            end
            check(wr_strb == '1, $sformatf("job %0o: data strobes %h", block.job, wr_strb));
          end else if (request_tag_q[15:14] == 2'd1) begin
            automatic int unsigned lane = block.cbs_addr[5:4];
            automatic logic [127:0] record = wr_data[128*lane+:128];
            check(wr_strb == 64'hFFFF << (16 * lane), $sformatf(
                  "job %0o: status strobes %h", block.job, wr_strb));
            check(record[MZ_S_PASS] == block.pass && record[MZ_S_ITER+:8] == block.iter &&
                  record[MZ_S_CB_INDEX+:16] == {8'd0, block.cb} &&
                  record[MZ_S_CB_CRC+:24] == block.crc, $sformatf(
                  "job %0o: status record %h", block.job, record));
          end
        end
      end

      if (cbw_valid) begin
        automatic int index = find_block(cbw_job);
        check(index >= 0, $sformatf("written event of unknown job %0o", cbw_job));
        if (index >= 0) begin
          automatic block_c block = blocks[index];
          check(cbw_cb == block.cb && cbw_pass == block.pass && cbw_iter == block.iter &&
                !cbw_aborted && cbw_tbcrc == block.crc, $sformatf(
                "job %0o: written event cb %0d pass %0d iter %0d tbcrc %h", block.job, cbw_cb,
                cbw_pass, cbw_iter, cbw_tbcrc));
          blocks_done++;
        end
      end

      wrreq_ready <= $urandom_range(0, 3) != 0;
      wr_ready    <= $urandom_range(0, 3) != 0;
    end
  end

  // WATCHDOG
  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    $fatal(1, "tb_mz_opk_soft: watchdog, %0d blocks done", blocks_done);
  end

  // CASES
  // Done before hard bits: engines 1 and 3 offer hard bits together, the queue-1 block on engine 1
  // is served first and slowly, and SOR finishes engine 3's soft block meanwhile.
  task automatic done_before_hard_bits();
    block_c first = new(1, 6'o10, 1'b0, 8, 12);
    block_c second = new(3, 6'o21, 1'b1, 4, 0);
    bit waiting;
    blocks.push_back(first);
    blocks.push_back(second);
    send_writeback(first);
    send_writeback(second);
    fork
      run_engine(first);
      run_engine(second);
      begin
        while (!hb_ready[1]) @(posedge clk);
        repeat (20) @(posedge clk);
        waiting = hb_valid[3] && !hb_ready[3];
        pulse_done(second);
        check(waiting, "engine 3's hard bits were taken before its SOR done");
      end
    join
    check(second.status_cycle > first.status_cycle, "engine 3's status record came first");
  endtask

  // Done after hard bits: the soft block is left pending until its done, while another engine's
  // block is served.
  task automatic done_after_hard_bits();
    block_c soft_block = new(0, 6'o31, 1'b1, 4, 0);
    block_c other = new(2, 6'o40, 1'b0, 4, 3);
    blocks.push_back(soft_block);
    blocks.push_back(other);
    send_writeback(soft_block);
    send_writeback(other);
    fork
      run_engine(soft_block);
      begin
        repeat (30) @(posedge clk);
        run_engine(other);
      end
      begin
        while (!res_valid[0]) @(posedge clk);
        repeat (150) @(posedge clk);
        check(soft_block.status_cycle == 0, "status record of a pending block before its done");
        pulse_done(soft_block);
      end
    join
    check(soft_block.status_cycle > soft_block.done_cycle, "status record before the done");
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    done_before_hard_bits();
    while (!idle) @(posedge clk);
    done_after_hard_bits();
    while (!idle) @(posedge clk);

    check(blocks_done == blocks.size(), $sformatf("%0d written events for %0d blocks", blocks_done,
                                                  blocks.size()));
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_opk_soft: %0d errors, %0d failed assertions", errors,
             mz_check_pkg::failures);
    $display("PASS tb_mz_opk_soft: %0d blocks, %0d checks, %0d cycles", blocks_done, checks, cycle);
    $finish;
  end

endmodule
