// Testbench of the CBG checks, C' and check 5 of mz_jfe_check against a reference of the rules.
module tb_mz_jfe_check;

`include "mz_defs.vh"

  localparam int WATCHDOG_CYCLES = 2000000;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         start;
  logic [511:0] desc;
  wire          done;
  wire  [ 16:1] fail;
  wire  [  7:0] sched;
  wire          partial;

  int unsigned  errors = 0;
  int unsigned  checks = 0;
  int unsigned  cycles = 0;

  always #5 clk = ~clk;

  mz_jfe_check u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_jfe_check_start_i  (start),
      .mz_jfe_check_desc_i   (desc),
      .mz_jfe_check_done_o   (done),
      .mz_jfe_check_fail_o   (fail),
      .mz_jfe_check_sched_o  (sched),
      .mz_jfe_check_partial_o(partial)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("FAIL tb_mz_jfe_check: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // REFERENCE
  // TS 38.214 grouping: M = min(N, C) groups, the first C mod M of ceil(C/M) blocks, the rest of
  // floor(C/M).
  typedef struct {
    bit          max_bad;
    bit          empty;
    bit          range_bad;
    bit          ea_bad;
    int unsigned blocks;
    bit          partial;
    bit          defined;  // the rules give M, the mask and C'
  } expect_t;

  function automatic expect_t reference(int unsigned c, int unsigned n, logic [7:0] cbgti,
                                        int unsigned ea_count);
    expect_t result;
    int unsigned groups = (n < c) ? n : c;
    result.max_bad   = !(n inside {2, 4, 6, 8});
    result.empty     = cbgti == 8'd0;
    result.range_bad = 1'b0;
    result.blocks    = 0;
    result.partial   = 1'b0;
    for (int group = 0; group < 8; group++) begin
      if (group >= groups && cbgti[group]) result.range_bad = 1'b1;
      if (group < groups && cbgti[group]) begin
        result.blocks += (c / groups) + ((group < c % groups) ? 1 : 0);
      end
      if (group < groups && !cbgti[group]) result.partial = 1'b1;
    end
    result.defined = !result.max_bad && !result.empty && !result.range_bad && c >= 1;
    result.ea_bad  = ea_count > result.blocks;
    return result;
  endfunction

  task automatic run_case(int unsigned c, int unsigned n, logic [7:0] cbgti, int unsigned ea_count,
                          bit cbg_en);
    expect_t want;
    desc = '0;
    desc[MZ_D_C+:8]        = 8'(c);
    desc[MZ_D_CBG_EN]      = cbg_en;
    desc[MZ_D_CBG_MAX+:4]  = 4'(n);
    desc[MZ_D_CBGTI+:8]    = cbgti;
    desc[MZ_D_EA_COUNT+:8] = 8'(ea_count);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    do @(posedge clk); while (!done);
    #1;
    checks++;
    if (!cbg_en) begin
      if (sched != 8'(c) || fail[16:13] != 4'd0 || partial) begin
        errors++;
        $error("without CBG_EN, C %0d: C' %0d, codes 16:13 %04b, partial %0b", c, sched,
               fail[16:13], partial);
      end
      return;
    end
    want = reference(c, n, cbgti, ea_count);
    if (fail[13] != want.max_bad || fail[14] != want.empty ||
        (!want.max_bad && c >= 1 && fail[15] != want.range_bad) ||
        (want.defined && (sched != 8'(want.blocks) || fail[16] != want.ea_bad ||
                          partial != want.partial))) begin
      errors++;
      $error("C %0d, N %0d, CBGTI %02h, EA_COUNT %0d: codes 16:13 %04b, C' %0d, partial %0b; expected 13 %0b 14 %0b 15 %0b 16 %0b, C' %0d, partial %0b",
             c, n, cbgti, ea_count, fail[16:13], sched, partial, want.max_bad, want.empty,
             want.range_bad, want.ea_bad, want.blocks, want.partial);
    end
  endtask

  // Check 5: C blocks of K' - L bits hold TBS bits and the L_TB CRC bits, which lie in the last block
  function automatic bit tb_refused(int unsigned c, int unsigned kp, int unsigned tbs);
    int segment = int'(kp) - ((c > 1) ? 24 : 0);
    int crc = (tbs > 3824) ? 24 : 16;
    if (c == 0 || tbs == 0 || tbs % 8 != 0 || segment < 0 || segment % 8 != 0) return 1'b1;
    if (int'(c) * segment != int'(tbs) + crc) return 1'b1;
    return c > 1 && segment < crc;
  endfunction

  task automatic run_tb_case(int unsigned c, int unsigned kp, int unsigned tbs);
    bit want = tb_refused(c, kp, tbs);
    desc = '0;
    desc[MZ_D_C+:8]    = 8'(c);
    desc[MZ_D_KP+:16]  = 16'(kp);
    desc[MZ_D_TBS+:24] = 24'(tbs);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    do @(posedge clk); while (!done);
    #1;
    checks++;
    if (fail[5] != want) begin
      errors++;
      $error("C %0d, KP %0d, TBS %0d: code 5 %0b, expected %0b", c, kp, tbs, fail[5], want);
    end
  endtask

  // A case the interface names, with its result
  task automatic named_tb_case(int unsigned c, int unsigned kp, int unsigned tbs, bit refused);
    if (tb_refused(c, kp, tbs) != refused) begin
      errors++;
      $error("reference gives C %0d, KP %0d, TBS %0d refused %0b", c, kp, tbs, !refused);
    end
    run_tb_case(c, kp, tbs);
  endtask

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    desc  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Every C and N, every mask for small C, EA_COUNT on both sides of C'
    for (int c = 0; c < 256; c++) begin
      for (int n = 0; n < 16; n++) begin
        for (int mask = 0; mask < 256; mask += (c <= 8) ? 1 : 17) begin
          run_case(c, n, 8'(mask), (c * 7 + mask) % 256, 1'b1);
        end
      end
    end

    // EA_COUNT at C' and one above, for valid masks
    for (int c = 1; c < 256; c += 3) begin
      for (int n = 2; n <= 8; n += 2) begin
        int unsigned groups = (n < c) ? n : c;
        logic [7:0] mask = 8'((9'd1 << groups) - 9'd1) & 8'h5B;
        expect_t want;
        if (mask == 8'd0) mask = 8'd1;
        want = reference(c, n, mask, 0);
        run_case(c, n, mask, want.blocks, 1'b1);
        run_case(c, n, mask, want.blocks + 1, 1'b1);
      end
    end

    // Without CBG_EN the CBG fields are ignored
    for (int c = 0; c < 256; c += 5) begin
      run_case(c, 3, 8'hA5, c, 1'b0);
    end

    // Check 5: the CRC spread over more than the last block, and the sizes around it
    named_tb_case(3, 32, 8, 1'b1);
    named_tb_case(255, 40, 4056, 1'b1);
    named_tb_case(2, 40, 16, 1'b0);
    named_tb_case(2, 40, 8, 1'b1);
    named_tb_case(1, 24, 8, 1'b0);
    for (int c = 1; c < 256; c += (c < 8) ? 1 : 37) begin
      for (int segment = 0; segment <= 72; segment += 8) begin
        automatic int kp = segment + ((c > 1) ? 24 : 0);
        for (int crc = 16; crc <= 24; crc += 8) begin
          automatic int tbs = c * segment - crc;
          if (tbs > 0) begin
            run_tb_case(c, kp, tbs);
            run_tb_case(c, kp, tbs + 8);
            run_tb_case(c, kp + 4, tbs);
          end
        end
      end
      run_tb_case(c, 8448, c * (8448 - ((c > 1) ? 24 : 0)) - 24);
    end

    if (errors != 0 || mz_check_pkg::failures != 0) begin
      $display("FAIL tb_mz_jfe_check: %0d errors, %0d checker failures in %0d checks", errors,
               mz_check_pkg::failures, checks);
    end else begin
      $display("PASS tb_mz_jfe_check: %0d checks", checks);
    end
    $finish;
  end

endmodule
