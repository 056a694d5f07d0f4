// Handshake, receive-buffer and walk assertions for mz_rrc.
module mz_rrc_checker #(
    parameter int LANES = 384,
    parameter int HARQ_W = 8,
    parameter int CBP_W = 464
) (
    input logic             clk,
    input logic             rst_n,
    // PORTS
    input logic             rx_valid,
    input logic             rx_ready,
    input logic             rx_last,
    input logic [CBP_W-1:0] rx_prm,
    input logic             ib_wr_en,
    input logic [      2:0] ib_wr_buf,
    input logic [      8:0] ib_wr_addr,
    input logic             cb_done_valid,
    input logic [      2:0] cb_done_buf,
    input logic             pf_valid,
    input logic             pf_ready,
    input logic [CBP_W-1:0] pf_prm,
    input logic             walk_valid,
    input logic             walk_ready,
    input logic [CBP_W-1:0] walk_prm,
    input logic             chk_valid,
    input logic             chk_ready,
    input logic             dec_valid,
    input logic             dec_ready,
    input logic             verdict_valid,
    // INTERNALS
    input logic [      2:0] state,
    input logic [CBP_W-1:0] prm,
    input logic             tps_wr_valid,
    input logic             walk_rd_en,
    input logic             chunk_push,
    input logic             chunk_push_ready,
    input logic [      3:0] inflight,
    input logic [      6:0] pack_cols,
    input logic [      1:0] pack_plog,
    input logic             pack_busy,
    input logic             tps_fill_half,
    input logic [      1:0] tps_full,
    input logic [      2:0] tps_fill_count,
    input logic [      7:0] tps_row_half,
    input logic [     15:0] tps_row_full,
    input logic [     23:0] tps_row_count
);

  `include "mz_defs.vh"

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_RECV = 3'd2;
  localparam logic [2:0] ST_WALK = 3'd5;
  localparam logic [2:0] ST_VERDICT = 3'd6;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !rx_ready && !pf_valid && !walk_valid && !chk_valid && !ib_wr_en && !cb_done_valid)
  else mz_check_pkg::fail("rrc: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({rx_ready, pf_valid, walk_valid, chk_valid, dec_ready, ib_wr_en,
                   cb_done_valid}))
  else mz_check_pkg::fail("rrc: a_known_controls");

  // HANDSHAKES
  a_pf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_valid && !pf_ready |=> pf_valid && $stable(pf_prm))
  else mz_check_pkg::fail("rrc: a_pf_held");

  a_walk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !walk_ready |=> walk_valid && $stable(walk_prm))
  else mz_check_pkg::fail("rrc: a_walk_held");

  a_chk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && !chk_ready |=> chk_valid)
  else mz_check_pkg::fail("rrc: a_chk_held");

  // The dispatcher forwards the stream, so its source rules hold here too.
  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid)
  else mz_check_pkg::fail("rrc: a_rx_held");

  a_rx_only_when_receiving :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> state == ST_RECV)
  else mz_check_pkg::fail("rrc: a_rx_only_when_receiving");

  // PACKET LENGTH
  // A packet carries ceil(E/64) beats, which the transposer relies on to close its last group.
  int unsigned beats;
  wire [15:0] prm_e = prm[MZ_P_E+:16];
  wire [10:0] expected_beats = prm_e[15:6] + {10'd0, |prm_e[5:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats <= 0;
    else if (rx_valid && rx_ready) beats <= rx_last ? 0 : beats + 1;
  end

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && rx_ready && rx_last |-> beats + 1 == expected_beats)
  else mz_check_pkg::fail("rrc: a_packet_length");

  // RECEIVE BUFFER
  a_no_write_during_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(tps_wr_valid && walk_rd_en))
  else mz_check_pkg::fail("rrc: a_no_write_during_walk");

  // The last read issues in the cycle after the walk state ends.
  a_walk_reads_only_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rd_en |-> state == ST_WALK || $past(state) == ST_WALK)
  else mz_check_pkg::fail("rrc: a_walk_reads_only_in_walk");

  // CHUNK FIFO
  a_chunk_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_push |-> chunk_push_ready)
  else mz_check_pkg::fail("rrc: a_chunk_room");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 4'd8)
  else mz_check_pkg::fail("rrc: a_credit_range");

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> state == ST_WALK || state == ST_VERDICT)
  else mz_check_pkg::fail("rrc: a_verdict_expected");

  // POOL WRITES
  a_pool_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ib_wr_en |-> ib_wr_addr < ({2'b00, pack_cols} << pack_plog))
  else mz_check_pkg::fail("rrc: a_pool_write_in_range");

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_done_valid |-> ib_wr_en && (cb_done_buf == ib_wr_buf) && !pack_busy)
  else mz_check_pkg::fail("rrc: a_done_after_writes");

  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready |=> dec_valid)
  else mz_check_pkg::fail("rrc: a_dec_held");

  // TRANSPOSER ROW COPIES
  a_tps_row_half_copies :
  assert property (@(posedge clk) disable iff (!rst_n) tps_row_half == {8{tps_fill_half}})
  else mz_check_pkg::fail("rrc: a_tps_row_half_copies");

  a_tps_row_full_copies :
  assert property (@(posedge clk) disable iff (!rst_n) tps_row_full == {8{tps_full}})
  else mz_check_pkg::fail("rrc: a_tps_row_full_copies");

  a_tps_row_count_copies :
  assert property (@(posedge clk) disable iff (!rst_n) tps_row_count == {8{tps_fill_count}})
  else mz_check_pkg::fail("rrc: a_tps_row_count_copies");

  // COVER
  c_walk_restart : cover property (@(posedge clk) disable iff (!rst_n) state == 3'd7);
  c_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
      state == ST_WALK ##1 state == ST_IDLE ##1 rx_valid);

endmodule

bind mz_rrc mz_rrc_checker #(
    .LANES (LANES),
    .HARQ_W(HARQ_W),
    .CBP_W (CBP_W)
) u_rrc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_valid        (mz_rrc_rx_valid_i),
    .rx_ready        (mz_rrc_rx_ready_o),
    .rx_last         (mz_rrc_rx_last_i),
    .rx_prm          (mz_rrc_rx_prm_i),
    .ib_wr_en        (mz_rrc_ib_wr_en_o),
    .ib_wr_buf       (mz_rrc_ib_wr_buf_o),
    .ib_wr_addr      (mz_rrc_ib_wr_addr_o),
    .cb_done_valid   (mz_rrc_cb_done_valid_o),
    .cb_done_buf     (mz_rrc_cb_done_buf_o),
    .pf_valid        (mz_rrc_pf_valid_o),
    .pf_ready        (mz_rrc_pf_ready_i),
    .pf_prm          (mz_rrc_pf_prm_o),
    .walk_valid      (mz_rrc_walk_valid_o),
    .walk_ready      (mz_rrc_walk_ready_i),
    .walk_prm        (mz_rrc_walk_prm_o),
    .chk_valid       (mz_rrc_chk_valid_o),
    .chk_ready       (mz_rrc_chk_ready_i),
    .dec_valid       (mz_rrc_dec_valid_i),
    .dec_ready       (mz_rrc_dec_ready_o),
    .verdict_valid   (mz_rrc_verdict_valid_i),
    .state           (state_q),
    .prm             (prm_q),
    .tps_wr_valid    (tps_wr_valid),
    .walk_rd_en      (walk_rd_en),
    .chunk_push      (chunk_push),
    .chunk_push_ready(chunk_push_ready),
    .inflight        (u_walk.inflight_q),
    .pack_cols       (u_pack.cols_q),
    .pack_plog       (u_pack.plog_q),
    .pack_busy       (u_pack.wr_busy_q),
    .tps_fill_half   (u_tps.fill_half_q),
    .tps_full        (u_tps.full_q),
    .tps_fill_count  (u_tps.fill_count_q),
    .tps_row_half    (u_tps.row_half_q),
    .tps_row_full    (u_tps.row_full_q),
    .tps_row_count   (u_tps.row_count_q)
);
