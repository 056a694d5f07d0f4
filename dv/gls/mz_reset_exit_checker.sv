`timescale 1ns / 1ps

module mz_reset_exit_checker #(
    parameter int CYCLES = 100
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_llr_tready,
    input logic       m_axi_awvalid,
    input logic       m_axi_wvalid,
    input logic       m_axi_bready,
    input logic       m_axi_arvalid,
    input logic       m_axi_rready,
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic [7:0] irq
);

  import mz_top_pkg::*;

  localparam int OUTPUTS = 19;

  int unsigned unknown_before_reset;
  int unsigned checked;
  int unsigned unknown_cycles;  // over every release
  int unsigned releases;
  bit in_reset;
  int unsigned unknown_count;
  bit report_unknown;
  int unsigned cycle_after;

  function automatic void read_output(input logic value, input string name);
    if ($isunknown(value)) begin
      unknown_count++;
      if (report_unknown)
        fail($sformatf("%s is %b in cycle %0d after the reset release", name, value, cycle_after));
    end
  endfunction

  function automatic int unsigned unknown_outputs(input bit report, input int unsigned after);
    unknown_count = 0;
    report_unknown = report;
    cycle_after = after;
    read_output(s_axis_llr_tready, "s_axis_llr_tready");
    read_output(m_axi_awvalid, "m_axi_awvalid");
    read_output(m_axi_wvalid, "m_axi_wvalid");
    read_output(m_axi_bready, "m_axi_bready");
    read_output(m_axi_arvalid, "m_axi_arvalid");
    read_output(m_axi_rready, "m_axi_rready");
    read_output(s_axil_awready, "s_axil_awready");
    read_output(s_axil_wready, "s_axil_wready");
    read_output(s_axil_bvalid, "s_axil_bvalid");
    read_output(s_axil_arready, "s_axil_arready");
    read_output(s_axil_rvalid, "s_axil_rvalid");
    for (int line = 0; line < 8; line++) read_output(irq[line], $sformatf("irq[%0d]", line));
    return unknown_count;
  endfunction

  // BEFORE RESET
  // The bench drives the reset low at 0.651 ns. The outputs are read just before, where registers
  // that start unknown must show through, or the run proves nothing about the reset.
  initial begin
    #0.5;
    unknown_before_reset = unknown_outputs(0, 0);
    $display("reset exit: %0d of %0d control outputs unknown before the reset",
             unknown_before_reset, OUTPUTS);
    if (unknown_before_reset == 0) fail("no control output is unknown before the reset");
  end

  // AFTER THE RELEASE
  // Outputs are read at every falling clock edge from the release to the end of the run, half a
  // cycle after the registers change.
  always @(negedge rst_n) in_reset = 1;

  always @(posedge rst_n) begin
    if (in_reset) begin
      in_reset = 0;
      checked  = 0;
      releases++;
    end
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1 && releases != 0) begin
      if (unknown_outputs(unknown_cycles < 4, checked + 1) != 0) unknown_cycles++;
      checked++;
    end
  end

  final begin
    $display("reset exit: %0d outputs read in %0d cycles after release %0d, unknown in %0d",
             OUTPUTS, checked, releases, unknown_cycles);
    if (releases == 0 || checked < CYCLES)
      $error(
          "reset exit: %0d cycles read after the last reset release, %0d needed", checked, CYCLES
      );
  end

endmodule
