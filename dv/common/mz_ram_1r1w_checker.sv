// Address and control assertions for mz_ram_1r1w.
module mz_ram_1r1w_checker #(
    parameter int DEPTH = 64,
    parameter int LANES = 1,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr,
    input logic [     LANES-1:0] we,
    input logic [ADDR_WIDTH-1:0] waddr
);

  a_known_enables :
  assert property (@(posedge clk) !$isunknown({re, we}))
  else mz_check_pkg::fail("ram_1r1w: a_known_enables");

  a_known_read :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else mz_check_pkg::fail("ram_1r1w: a_known_read");

  a_known_write :
  assert property (@(posedge clk) |we |-> !$isunknown(waddr))
  else mz_check_pkg::fail("ram_1r1w: a_known_write");

  a_raddr_in_range :
  assert property (@(posedge clk) re |-> raddr < DEPTH)
  else mz_check_pkg::fail("ram_1r1w: a_raddr_in_range");

  a_waddr_in_range :
  assert property (@(posedge clk) |we |-> waddr < DEPTH)
  else mz_check_pkg::fail("ram_1r1w: a_waddr_in_range");

endmodule
