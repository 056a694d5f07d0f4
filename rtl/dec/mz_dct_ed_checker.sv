// Assertions on the iteration decision and early-decision pass, bound into every mz_dct_ed.
module mz_dct_ed_checker #(
    parameter integer SH_W = 9
) (
    input wire clk,
    input wire rst_n,

    // command and decode events
    input wire       mz_dct_ed_clear_i,
    input wire       mz_dct_ed_restart_i,
    input wire       cmd_ed_q,
    input wire [7:0] cmd_ed_limit_q,
    input wire [7:0] mz_dct_ed_cmd_max_iter_i,

    // early-decision pass
    input wire       ed_switch,
    input wire       check_restart,
    input wire       mz_dct_ed_write_i,
    input wire       ed_pass_q,
    input wire       fallback_q,
    input wire [7:0] ed_iter_q,
    input wire [7:0] iter_finished_q,

    // decided bits
    input wire            count_valid,
    input wire [SH_W-1:0] mz_dct_ed_decide_count_i,
    input wire [SH_W-1:0] mz_dct_ed_reenable_count_i,
    input wire [    15:0] decided
);

  // FALLBACK
  a_fallback_room :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dct_ed_restart_i |-> iter_finished_q < mz_dct_ed_cmd_max_iter_i)
  else mz_check_pkg::fail($sformatf("dct_ed: fallback started with %0d of %0d iterations done",
                   iter_finished_q,
                   mz_dct_ed_cmd_max_iter_i
                   ));

  a_fallback_once :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dct_ed_restart_i || ed_switch |-> cmd_ed_q && !fallback_q && ed_pass_q)
  else mz_check_pkg::fail("dct_ed: fallback without an early-decision pass to end");

  a_reload_after_crc :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dct_ed_restart_i |-> $past(check_restart))
  else mz_check_pkg::fail("dct_ed: decoder input reloaded without a CRC mismatch at the end of the pass");

  a_fallback_pass_off :
  assert property (@(posedge clk) disable iff (!rst_n) fallback_q |-> !ed_pass_q)
  else mz_check_pkg::fail("dct_ed: early decision on during the fallback");

  // PASS BOOKKEEPING
  // The command registers take a new block a cycle before the clear, so that cycle is left out.
  a_ed_iter_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mz_dct_ed_clear_i |-> ed_iter_q <= iter_finished_q && (!cmd_ed_q || ed_iter_q <= cmd_ed_limit_q))
  else
    mz_check_pkg::fail($sformatf(
        "dct_ed: %0d early-decision iterations, %0d finished, limit %0d", ed_iter_q, iter_finished_q, cmd_ed_limit_q
    ));

  a_ed_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mz_dct_ed_clear_i && !cmd_ed_q |-> !ed_pass_q && !fallback_q && ed_iter_q == 8'd0)
  else mz_check_pkg::fail("dct_ed: early-decision state with early decision off");

  // DECIDED BITS
  a_decided_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid |-> {1'b0, decided} + {{(17 - SH_W) {1'b0}}, mz_dct_ed_decide_count_i} >= {{(17 - SH_W) {1'b0}}, mz_dct_ed_reenable_count_i})
  else mz_check_pkg::fail("dct_ed: more bits re-enabled than decided");

  // The lane counts of a write come two cycles after it.
  a_no_decisions_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mz_dct_ed_write_i && !ed_pass_q, 2
  ) |-> mz_dct_ed_decide_count_i == '0)
  else mz_check_pkg::fail($sformatf("dct_ed: %0d bits decided with early decision off", mz_dct_ed_decide_count_i));

  a_reload_clears_decided :
  assert property (@(posedge clk) disable iff (!rst_n) $past(mz_dct_ed_restart_i) |-> decided == 16'd0)
  else mz_check_pkg::fail("dct_ed: decided bits after the reload of the decoder input");

endmodule

bind mz_dct_ed mz_dct_ed_checker #(
    .SH_W(SH_W)
) u_dct_ed_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .mz_dct_ed_clear_i         (mz_dct_ed_clear_i),
    .mz_dct_ed_restart_i       (mz_dct_ed_restart_i),
    .cmd_ed_q                  (cmd_ed_q),
    .cmd_ed_limit_q            (cmd_ed_limit_q),
    .mz_dct_ed_cmd_max_iter_i  (mz_dct_ed_cmd_max_iter_i),
    .ed_switch                 (ed_switch),
    .check_restart             (check_restart),
    .mz_dct_ed_write_i         (mz_dct_ed_write_i),
    .ed_pass_q                 (ed_pass_q),
    .fallback_q                (fallback_q),
    .ed_iter_q                 (ed_iter_q),
    .iter_finished_q           (iter_finished_q),
    .count_valid               (count_valid),
    .mz_dct_ed_decide_count_i  (mz_dct_ed_decide_count_i),
    .mz_dct_ed_reenable_count_i(mz_dct_ed_reenable_count_i),
    .decided                   (decided)
);
