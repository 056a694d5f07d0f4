// Input assertions for mz_crc.
module mz_crc_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        valid,
    input logic [ 1:0] poly_sel,
    input logic [ 7:0] nbits,
    input logic [23:0] crc
);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, valid}))
  else mz_check_pkg::fail("crc: a_known_controls");

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown({poly_sel, nbits}))
  else mz_check_pkg::fail("crc: a_known_beat");

  a_beat_length :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> nbits >= 1 && nbits <= 128)
  else mz_check_pkg::fail("crc: a_beat_length");

  a_generator_code :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> poly_sel != 2'd3)
  else mz_check_pkg::fail("crc: a_generator_code");

  a_crc16_high_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && poly_sel == 2'd2 |=> crc[23:16] == 8'd0)
  else mz_check_pkg::fail("crc: a_crc16_high_clear");

endmodule
