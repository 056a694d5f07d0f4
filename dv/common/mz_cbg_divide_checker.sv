// Assertions for mz_cbg_divide.
module mz_cbg_divide_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic [7:0] c,
    input logic [3:0] n,
    input logic       done,
    input logic [3:0] m,
    input logic [7:0] k2,
    input logic [3:0] m1
);

  localparam int LATENCY = 5;

  // INPUTS HELD
  logic [7:0] c_q;
  logic [3:0] n_q;
  logic       busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      c_q <= c;
      n_q <= n;
    end
  end

  // HANDSHAKE
  a_known_start :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start))
  else mz_check_pkg::fail("cbg_divide: a_known_start");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q || done)
  else mz_check_pkg::fail("cbg_divide: a_start_idle");

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start ##1 !start [* (LATENCY - 1)] |=> done)
  else mz_check_pkg::fail("cbg_divide: a_done_latency");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy_q)
  else mz_check_pkg::fail("cbg_divide: a_done_after_start");

  // RESULT
  // C = M K2 + M1 with M1 below M, for every M from 1 up
  a_division :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> m == ((n_q < c_q) ? n_q : c_q[3:0]) &&
      (m == 4'd0 || ({4'd0, m} * k2 + m1 == {4'd0, c_q} && m1 < m)))
  else mz_check_pkg::fail($sformatf("cbg_divide: a_division, C %0d N %0d gave M %0d K2 %0d M1 %0d",
                                    c_q, n_q, m, k2, m1));

endmodule

bind mz_cbg_divide mz_cbg_divide_checker u_cbg_divide_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .start(mz_cbg_divide_start_i),
    .c    (mz_cbg_divide_c_i),
    .n    (mz_cbg_divide_n_i),
    .done (mz_cbg_divide_done_o),
    .m    (mz_cbg_divide_m_o),
    .k2   (mz_cbg_divide_k2_o),
    .m1   (mz_cbg_divide_m1_o)
);
