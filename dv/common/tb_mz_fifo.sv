// Testbench of mz_fifo in flops and behind a RAM.
module tb_mz_fifo;

  localparam int AGENTS = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic [AGENTS-1:0] done;
  int unsigned errors[AGENTS];
  int unsigned checks[AGENTS];

  always #5 clk = ~clk;

  fifo_agent #(
      .DEPTH(8),
      .WIDTH(16)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  fifo_agent #(
      .DEPTH(2),
      .WIDTH(8)
  ) u_flops_small (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  fifo_agent #(
      .DEPTH(256),
      .WIDTH(40)
  ) u_ram (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // END OF TEST
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_fifo: watchdog after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    disable fork;
    total_errors = 0;
    total_checks = 0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      total_errors += errors[agent];
      total_checks += checks[agent];
    end
    if (total_errors != 0 || total_checks == 0 || mz_check_pkg::failures != 0) begin
      $fatal(1, "FAIL tb_mz_fifo: %0d errors in %0d cycles checked, %0d failed assertions", total_errors,
             total_checks, mz_check_pkg::failures);
    end
    $display("PASS tb_mz_fifo: %0d cycles checked", total_checks);
    $finish;
  end

endmodule
