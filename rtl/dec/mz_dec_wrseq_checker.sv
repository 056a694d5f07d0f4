// Assertions on the phase 2 sequencer, bound into every mz_dec_wrseq.
module mz_dec_wrseq_checker #(
    parameter integer Q_BANKS = 3
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] wait_count_q,
    input wire       wait_push,
    input wire       from_wait,
    input wire       from_elig,
    input wire       elig,
    input wire       cur_valid_q,
    input wire       elig_same,
    input wire [4:0] sel_slot,
    input wire [4:0] sel_deg,
    input wire       mz_dec_wrseq_q_rd_en_o,
    input wire       mz_dec_wrseq_q_bypass_o,
    input wire       mz_dec_wrseq_wr_en_o,
    input wire       p1_valid_q
);

  localparam [1:0] WAIT_MAX = Q_BANKS[1:0];

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count_q < WAIT_MAX || !wait_push || from_wait)
  else mz_check_pkg::fail("wrseq: waiting list overflows");

  a_wait_order :
  assert property (@(posedge clk) disable iff (!rst_n) from_elig |-> elig && wait_count_q == 2'd0)
  else mz_check_pkg::fail("wrseq: sub-layer taken ahead of the waiting list");

  a_sub_layer_whole :
  assert property (@(posedge clk) disable iff (!rst_n) cur_valid_q |-> mz_dec_wrseq_q_rd_en_o)
  else mz_check_pkg::fail("wrseq: gap inside the writes of a sub-layer");

  a_slot_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_wrseq_q_rd_en_o |-> sel_slot < sel_deg)
  else mz_check_pkg::fail($sformatf("wrseq: Q read of slot %0d in a row of %0d edges", sel_slot, sel_deg));

  a_bypass_at_eligibility :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_wrseq_q_bypass_o == (from_elig && elig_same))
  else mz_check_pkg::fail("wrseq: Q bypass flag differs from the sub-layer taken");

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_wrseq_wr_en_o == $past(p1_valid_q))
  else mz_check_pkg::fail("wrseq: APP write without its Q read two cycles before");

endmodule

bind mz_dec_wrseq mz_dec_wrseq_checker #(
    .Q_BANKS(Q_BANKS)
) u_wrseq_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wait_count_q           (wait_count_q),
    .wait_push              (wait_push),
    .from_wait              (from_wait),
    .from_elig              (from_elig),
    .elig                   (elig),
    .cur_valid_q            (cur_valid_q),
    .elig_same              (elig_entry[B_SAME]),
    .sel_slot               (sel_slot),
    .sel_deg                (sel_deg),
    .mz_dec_wrseq_q_rd_en_o (mz_dec_wrseq_q_rd_en_o),
    .mz_dec_wrseq_q_bypass_o(mz_dec_wrseq_q_bypass_o),
    .mz_dec_wrseq_wr_en_o   (mz_dec_wrseq_wr_en_o),
    .p1_valid_q             (p1_valid_q)
);
