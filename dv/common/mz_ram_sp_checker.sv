// Address and control assertions for mz_ram_sp.
module mz_ram_sp_checker #(
    parameter int DEPTH = 64,
    parameter int LANES = 1,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  en,
    input logic [     LANES-1:0] we,
    input logic [ADDR_WIDTH-1:0] addr
);

  a_known_enable :
  assert property (@(posedge clk) !$isunknown(en))
  else mz_check_pkg::fail("ram_sp: a_known_enable");

  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else mz_check_pkg::fail("ram_sp: a_known_access");

  a_addr_in_range :
  assert property (@(posedge clk) en |-> addr < DEPTH)
  else mz_check_pkg::fail("ram_sp: a_addr_in_range");

endmodule
