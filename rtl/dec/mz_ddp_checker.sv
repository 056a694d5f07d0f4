// Assertions on the decoder datapath, bound into every mz_ddp.
module mz_ddp_checker #(
    parameter integer Q_AW = 6
) (
    input wire clk,
    input wire rst_n,

    // memories
    input wire            cm_read,
    input wire            cm_write,
    input wire            cm_pend_q,
    input wire            s4_decode,
    input wire            s4_last_q,
    input wire            mz_dct_q_rd_en_i,
    input wire            mz_dct_q_bypass_i,
    input wire            q_read,
    input wire [Q_AW-1:0] q_read_addr,
    input wire [Q_AW-1:0] q_write_addr,
    input wire            mz_dct_wr_en_i,
    input wire            mz_dct_ld_en_i,

    // hard bits
    input wire         mz_ddp_hb_valid_o,
    input wire [127:0] mz_ddp_hb_data_o,
    input wire [  7:0] mz_ddp_hb_nbits_o,
    input wire         credit_zero,
    input wire         column_issue
);

  // ONE READ AND ONE WRITE A CYCLE
  a_cm_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_read && cm_write))
  else $error("ddp: check memory read and written in one cycle");

  a_cm_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s4_decode && s4_last_q && cm_pend_q |-> cm_write)
  else $error("ddp: check memory write dropped by the next sub-layer");

  a_app_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mz_dct_wr_en_i && mz_dct_ld_en_i))
  else $error("ddp: two APP writes in one cycle");

  // The Q store returns the old word on a read of the address written in the same cycle. The bypass
  // flag comes from the sub-layer order, so these two check it against the addresses.
  a_q_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) q_read && s4_decode |-> q_read_addr != q_write_addr)
  else $error("ddp: Q store read of slot %0d while it is written", q_read_addr);

  a_q_bypass_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_q_bypass_i |-> mz_dct_q_rd_en_i && s4_decode && q_read_addr == q_write_addr)
  else $error("ddp: Q bypass of slot %0d without its phase 1 write", q_read_addr);

  // HARD BITS
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) column_issue |-> !credit_zero)
  else $error("ddp: readout column issued without room in the column queue");

  a_beat_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_ddp_hb_valid_o && mz_ddp_hb_nbits_o < 8'd128 |->
      (mz_ddp_hb_data_o & ({128{1'b1}} << mz_ddp_hb_nbits_o)) == 128'd0)
  else $error("ddp: hard-bit beat has bits set at or above its count");

endmodule

bind mz_ddp mz_ddp_checker #(
    .Q_AW(Q_AW)
) u_ddp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cm_read          (cm_read),
    .cm_write         (cm_write),
    .cm_pend_q        (cm_pend_q),
    .s4_decode        (s4_decode),
    .s4_last_q        (s4_last_q),
    .mz_dct_q_rd_en_i (mz_dct_q_rd_en_i),
    .mz_dct_q_bypass_i(mz_dct_q_bypass_i),
    .q_read           (q_read),
    .q_read_addr      (q_addr(mz_dct_q_rd_bank_i, mz_dct_q_rd_slot_i)),
    .q_write_addr     (q_addr(s4_bank_q, s4_slot_q)),
    .mz_dct_wr_en_i   (mz_dct_wr_en_i),
    .mz_dct_ld_en_i   (mz_dct_ld_en_i),
    .mz_ddp_hb_valid_o(mz_ddp_hb_valid_o),
    .mz_ddp_hb_data_o (mz_ddp_hb_data_o),
    .mz_ddp_hb_nbits_o(mz_ddp_hb_nbits_o),
    .credit_zero      (!mz_ddp_ro_credit_o),
    .column_issue     (mz_dct_rd_en_i && mz_dct_rd_first_i && (mz_dct_rd_mode_i == MODE_READOUT))
);
