// Assertions on the soft readout, bound into every mz_dec_soft.
module mz_dec_soft_checker (
    input wire clk,
    input wire rst_n,

    input wire        start_i,
    input wire [15:0] ncb_i,
    input wire        issue_i,
    input wire        issue_first_i,
    input wire        credit_o,
    input wire        word_valid_i,
    input wire [ 1:0] word_i,
    input wire [ 2:0] gather_left_q,
    input wire        push,
    input wire [ 3:0] debt_q,

    input wire         so_valid_o,
    input wire         so_ready_i,
    input wire [511:0] so_data_o,
    input wire [ 15:0] so_k_o,
    input wire [  6:0] so_count_o,
    input wire         so_last_o
);

  // NEXT POSITION
  reg [15:0] next_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_k_q <= 16'd0;
    end else if (start_i) begin
      next_k_q <= 16'd0;
    end else if (so_valid_o && so_ready_i) begin
      next_k_q <= so_k_o + {9'd0, so_count_o};
    end
  end

  // HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) so_valid_o && !so_ready_i |=> so_valid_o)
  else mz_check_pkg::fail("soft: chunk withdrawn before it was taken");

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) so_valid_o && !so_ready_i |=> $stable(
      so_data_o
  ) && $stable(
      so_k_o
  ) && $stable(
      so_count_o
  ) && $stable(
      so_last_o
  ))
  else mz_check_pkg::fail("soft: chunk changed while stalled");

  // CHUNK CONTENTS
  a_k_order :
  assert property (@(posedge clk) disable iff (!rst_n) so_valid_o |-> so_k_o == next_k_q)
  else mz_check_pkg::fail($sformatf("soft: chunk at k %0d, expected %0d", so_k_o, next_k_q));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) so_valid_o |-> so_count_o >= 7'd1 && so_count_o <= 7'd64)
  else mz_check_pkg::fail($sformatf("soft: chunk of %0d positions", so_count_o));

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      so_valid_o |-> so_last_o == ({1'b0, so_k_o} + {10'd0, so_count_o} == {1'b0, ncb_i}))
  else
    mz_check_pkg::fail(
        $sformatf("soft: last %0d on the chunk at k %0d count %0d, NCB %0d", so_last_o, so_k_o, so_count_o, ncb_i));

  a_past_ncb :
  assert property (@(posedge clk) disable iff (!rst_n) so_valid_o |-> {1'b0, so_k_o} + {10'd0, so_count_o} <= {1'b0, ncb_i})
  else mz_check_pkg::fail("soft: chunk past NCB");

  a_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      so_valid_o && so_count_o < 7'd64 |-> (so_data_o & ({512{1'b1}} << {so_count_o, 3'd0})) == 512'd0)
  else mz_check_pkg::fail("soft: bytes set at or above the chunk count");

  // ISSUE AND GATHER
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue_i && issue_first_i |-> credit_o)
  else mz_check_pkg::fail("soft: column issued without credit");

  a_gather_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid_i && word_i == 2'd0 |-> gather_left_q == 3'd0 || (gather_left_q == 3'd1 && push))
  else mz_check_pkg::fail("soft: column landed on a column still being pushed");

  a_debt :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> debt_q != 4'd0)
  else mz_check_pkg::fail("soft: chunk pushed that was never issued");

endmodule

bind mz_dec_soft mz_dec_soft_checker u_soft_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_i      (start_i),
    .ncb_i        (ncb_i),
    .issue_i      (issue_i),
    .issue_first_i(issue_first_i),
    .credit_o     (credit_o),
    .word_valid_i (word_valid_i),
    .word_i       (word_i),
    .gather_left_q(gather_left_q),
    .push         (push),
    .debt_q       (debt_q),
    .so_valid_o   (so_valid_o),
    .so_ready_i   (so_ready_i),
    .so_data_o    (so_data_o),
    .so_k_o       (so_k_o),
    .so_count_o   (so_count_o),
    .so_last_o    (so_last_o)
);
