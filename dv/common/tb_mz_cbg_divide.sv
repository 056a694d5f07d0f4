// Testbench of mz_cbg_divide over every C from 1 to 255 and N of 2, 4, 6 and 8.
module tb_mz_cbg_divide;

  localparam int LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 100000;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       start;
  logic [7:0] c;
  logic [3:0] n;
  wire        done;
  wire  [3:0] m;
  wire  [7:0] k2;
  wire  [3:0] m1;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  int unsigned dones = 0;

  always #5 clk = ~clk;

  mz_cbg_divide u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_cbg_divide_start_i(start),
      .mz_cbg_divide_c_i    (c),
      .mz_cbg_divide_n_i    (n),
      .mz_cbg_divide_done_o (done),
      .mz_cbg_divide_m_o    (m),
      .mz_cbg_divide_k2_o   (k2),
      .mz_cbg_divide_m1_o   (m1)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (done) dones++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("FAIL tb_mz_cbg_divide: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // EXPECTED GROUPING
  // Groups are filled one block at a time in turn, which gives the sizes of the rule without a
  // division: the first C mod M groups end one block longer.
  task automatic expected(input int blocks, input int limit, output int groups, output int size,
                          output int longer);
    int count[8];
    groups = (limit < blocks) ? limit : blocks;
    for (int group = 0; group < 8; group++) count[group] = 0;
    for (int block = 0; block < blocks; block++) count[block%groups]++;
    size   = count[groups-1];
    longer = 0;
    for (int group = 0; group < groups; group++) if (count[group] > size) longer++;
    check(longer == 0 || count[0] == size + 1,
          $sformatf("bench: C %0d N %0d uneven", blocks, limit));
  endtask

  // One division with a gap of idle cycles before the next start
  task automatic divide(input int blocks, input int limit, input int gap);
    int groups, size, longer;
    int waited;
    expected(blocks, limit, groups, size, longer);
    c     <= blocks[7:0];
    n     <= limit[3:0];
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    c     <= 8'hxx;
    n     <= 4'hx;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!done && waited < 2 * LATENCY);
    check(done && waited == LATENCY, $sformatf("C %0d N %0d: done after %0d cycles, expected %0d",
                                               blocks, limit, waited, LATENCY));
    check(m == groups[3:0] && k2 == size[7:0] && m1 == longer[3:0],
          $sformatf("C %0d N %0d: M %0d K2 %0d M1 %0d, expected %0d %0d %0d", blocks, limit, m, k2,
                    m1, groups, size, longer));
    repeat (gap) begin
      @(posedge clk);
      check(!done && m == groups[3:0] && k2 == size[7:0] && m1 == longer[3:0],
            $sformatf("C %0d N %0d: result not held", blocks, limit));
    end
  endtask

  initial begin
    int unsigned starts;
    starts = 0;
    rst_n = 1'b0;
    start = 1'b0;
    c     = 8'd0;
    n     = 4'd0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int limit = 2; limit <= 8; limit += 2) begin
      for (int blocks = 1; blocks <= 255; blocks++) begin
        // Gaps of 0 to 3 cycles, so a start also falls in the cycle after a done
        divide(blocks, limit, blocks % 4);
        starts++;
      end
    end
    @(posedge clk);
    check(dones == starts, $sformatf("%0d done pulses for %0d starts", dones, starts));
    if (errors == 0) begin
      $display("PASS tb_mz_cbg_divide: %0d checks, %0d divisions", checks, starts);
    end else begin
      $display("FAIL tb_mz_cbg_divide: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
