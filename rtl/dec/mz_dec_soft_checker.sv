// Assertions on the soft readout, bound into every mz_dec_soft.
module mz_dec_soft_checker (
    input wire clk,
    input wire rst_n,

    input wire        mz_dec_soft_start_i,
    input wire [15:0] mz_dec_soft_ncb_i,
    input wire        mz_dec_soft_issue_i,
    input wire        mz_dec_soft_issue_first_i,
    input wire        mz_dec_soft_credit_o,
    input wire        mz_dec_soft_word_valid_i,
    input wire [ 1:0] mz_dec_soft_word_i,
    input wire [ 2:0] gather_left_q,
    input wire        push,
    input wire [ 3:0] debt_q,

    input wire         mz_dec_soft_so_valid_o,
    input wire         mz_dec_soft_so_ready_i,
    input wire [511:0] mz_dec_soft_so_data_o,
    input wire [ 15:0] mz_dec_soft_so_k_o,
    input wire [  6:0] mz_dec_soft_so_count_o,
    input wire         mz_dec_soft_so_last_o
);

  // NEXT POSITION
  reg [15:0] next_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_k_q <= 16'd0;
    end else if (mz_dec_soft_start_i) begin
      next_k_q <= 16'd0;
    end else if (mz_dec_soft_so_valid_o && mz_dec_soft_so_ready_i) begin
      next_k_q <= mz_dec_soft_so_k_o + {9'd0, mz_dec_soft_so_count_o};
    end
  end

  // HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_so_valid_o && !mz_dec_soft_so_ready_i |=> mz_dec_soft_so_valid_o)
  else mz_check_pkg::fail("soft: chunk withdrawn before it was taken");

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_so_valid_o && !mz_dec_soft_so_ready_i |=> $stable(
      mz_dec_soft_so_data_o
  ) && $stable(
      mz_dec_soft_so_k_o
  ) && $stable(
      mz_dec_soft_so_count_o
  ) && $stable(
      mz_dec_soft_so_last_o
  ))
  else mz_check_pkg::fail("soft: chunk changed while stalled");

  // CHUNK CONTENTS
  a_k_order :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_so_valid_o |-> mz_dec_soft_so_k_o == next_k_q)
  else mz_check_pkg::fail($sformatf("soft: chunk at k %0d, expected %0d", mz_dec_soft_so_k_o, next_k_q));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_so_valid_o |-> mz_dec_soft_so_count_o >= 7'd1 && mz_dec_soft_so_count_o <= 7'd64)
  else mz_check_pkg::fail($sformatf("soft: chunk of %0d positions", mz_dec_soft_so_count_o));

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dec_soft_so_valid_o |-> mz_dec_soft_so_last_o == ({1'b0, mz_dec_soft_so_k_o} + {10'd0, mz_dec_soft_so_count_o} == {1'b0, mz_dec_soft_ncb_i}))
  else
    mz_check_pkg::fail($sformatf(
                       "soft: last %0d on the chunk at k %0d count %0d, NCB %0d",
                       mz_dec_soft_so_last_o,
                       mz_dec_soft_so_k_o,
                       mz_dec_soft_so_count_o,
                       mz_dec_soft_ncb_i
                       ));

  a_past_ncb :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_so_valid_o |-> {1'b0, mz_dec_soft_so_k_o} + {10'd0, mz_dec_soft_so_count_o} <= {1'b0, mz_dec_soft_ncb_i})
  else mz_check_pkg::fail("soft: chunk past NCB");

  a_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dec_soft_so_valid_o && mz_dec_soft_so_count_o < 7'd64 |-> (mz_dec_soft_so_data_o & ({512{1'b1}} << {mz_dec_soft_so_count_o, 3'd0})) == 512'd0)
  else mz_check_pkg::fail("soft: bytes set at or above the chunk count");

  // ISSUE AND GATHER
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dec_soft_issue_i && mz_dec_soft_issue_first_i |-> mz_dec_soft_credit_o)
  else mz_check_pkg::fail("soft: column issued without credit");

  a_gather_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dec_soft_word_valid_i && mz_dec_soft_word_i == 2'd0 |-> gather_left_q == 3'd0 || (gather_left_q == 3'd1 && push))
  else mz_check_pkg::fail("soft: column landed on a column still being pushed");

  a_debt :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> debt_q != 4'd0)
  else mz_check_pkg::fail("soft: chunk pushed that was never issued");

endmodule

bind mz_dec_soft mz_dec_soft_checker u_soft_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .mz_dec_soft_start_i      (mz_dec_soft_start_i),
    .mz_dec_soft_ncb_i        (mz_dec_soft_ncb_i),
    .mz_dec_soft_issue_i      (mz_dec_soft_issue_i),
    .mz_dec_soft_issue_first_i(mz_dec_soft_issue_first_i),
    .mz_dec_soft_credit_o     (mz_dec_soft_credit_o),
    .mz_dec_soft_word_valid_i (mz_dec_soft_word_valid_i),
    .mz_dec_soft_word_i       (mz_dec_soft_word_i),
    .gather_left_q            (gather_left_q),
    .push                     (push),
    .debt_q                   (debt_q),
    .mz_dec_soft_so_valid_o   (mz_dec_soft_so_valid_o),
    .mz_dec_soft_so_ready_i   (mz_dec_soft_so_ready_i),
    .mz_dec_soft_so_data_o    (mz_dec_soft_so_data_o),
    .mz_dec_soft_so_k_o       (mz_dec_soft_so_k_o),
    .mz_dec_soft_so_count_o   (mz_dec_soft_so_count_o),
    .mz_dec_soft_so_last_o    (mz_dec_soft_so_last_o)
);
