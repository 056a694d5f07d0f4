// Testbench of the RAM wrappers in flops and, with MZ_ASAP7_MACROS, in macro tiles.
module tb_mz_ram;

  localparam int AGENTS = 7;
  localparam int WATCHDOG_CYCLES = 200000;

`ifdef MZ_ASAP7_MACROS
  localparam bit MACROS = 1;
`else
  localparam bit MACROS = 0;
`endif

  logic clk = 1'b0;
  logic [AGENTS-1:0] done;
  int unsigned errors[AGENTS];
  int unsigned checks[AGENTS];

  always #5 clk = ~clk;

  // SINGLE PORT
  // flops in both builds
  ram_sp_agent #(
      .DEPTH(64),
      .WIDTH(32),
      .LANES(4)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  // five rows by two columns of 64x20, last row partly used
  ram_sp_agent #(
      .DEPTH     (300),
      .WIDTH     (40),
      .LANES     (4),
      .WHOLE_WORD(MACROS)
  ) u_sp_rows (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // one row of three 64x28
  ram_sp_agent #(
      .DEPTH     (64),
      .WIDTH     (84),
      .LANES     (2),
      .WHOLE_WORD(MACROS)
  ) u_sp_columns (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // one 128x64, 8 rows unused
  ram_sp_agent #(
      .DEPTH     (120),
      .WIDTH     (64),
      .LANES     (8),
      .WHOLE_WORD(MACROS)
  ) u_sp_single (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // ONE READ ONE WRITE
  // flops in both builds
  ram_1r1w_agent #(
      .DEPTH(32),
      .WIDTH(16),
      .LANES(2)
  ) u_rf_flops (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // seven rows by three columns of 32x46, top columns padded
  ram_1r1w_agent #(
      .DEPTH(200),
      .WIDTH(96),
      .LANES(3)
  ) u_rf_rows (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  // one 128x64
  ram_1r1w_agent #(
      .DEPTH(120),
      .WIDTH(64),
      .LANES(4)
  ) u_rf_single (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

`ifdef MZ_ASAP7_MACROS
  // Each large instance must have been mapped to macros in this build
  initial begin
    $display("macro tiles: %m.u_sp_rows.u_dut.g_macro.u_tiles SHAPE %0d",
             u_sp_rows.u_dut.g_macro.u_tiles.SHAPE);
    $display("macro tiles: %m.u_sp_columns.u_dut.g_macro.u_tiles SHAPE %0d",
             u_sp_columns.u_dut.g_macro.u_tiles.SHAPE);
    $display("macro tiles: %m.u_sp_single.u_dut.g_macro.u_tiles SHAPE %0d",
             u_sp_single.u_dut.g_macro.u_tiles.SHAPE);
    $display("macro tiles: %m.u_rf_rows.u_dut.g_macro.u_tiles SHAPE %0d",
             u_rf_rows.u_dut.g_macro.u_tiles.SHAPE);
    $display("macro tiles: %m.u_rf_single.u_dut.g_macro.u_tiles SHAPE %0d",
             u_rf_single.u_dut.g_macro.u_tiles.SHAPE);
  end
`endif

  // END OF TEST
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_ram: watchdog after %0d cycles", WATCHDOG_CYCLES);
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
      $fatal(1, "FAIL tb_mz_ram: %0d errors in %0d checks, %0d failed assertions", total_errors,
             total_checks, mz_check_pkg::failures);
    end
    $display("PASS tb_mz_ram (%s build): %0d reads checked", MACROS ? "macro" : "flop",
             total_checks);
    $finish;
  end

endmodule
