// Handshake, buffer and output-order assertions for mz_rmt.
module mz_rmt_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         cw_wr_en,
    input logic         cw_wr_buf,
    input logic [  6:0] cw_wr_col,
    input logic [  1:0] cw_free,
    input logic         cb_valid,
    input logic         cb_ready,
    input logic [ 87:0] cb_fields,
    input logic         wrreq_valid,
    input logic         wrreq_ready,
    input logic [ 63:0] wrreq_addr,
    input logic [ 15:0] wrreq_beats,
    input logic [  3:0] wrreq_id,
    input logic [ 15:0] wrreq_tag,
    input logic         wrreq_issued,
    input logic         wr_valid,
    input logic         wr_ready,
    input logic [511:0] wr_data,
    input logic [ 63:0] wr_strb,
    input logic         done_valid,
    input logic         done_ready,
    input logic [  5:0] done_job,
    input logic [511:0] done_rec,
    input logic [  1:0] tps_full,
    input logic [  5:0] unissued,
    input logic         idle,
    input logic         walk_start,
    input logic [ 72:0] walk_fields
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cb_ready && !wrreq_valid && !wr_valid && !done_valid)
  else mz_check_pkg::fail("rmt: a_quiet_in_reset");

  // CODE WORDS
  a_cw_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) cw_wr_en |-> cw_free[cw_wr_buf] && cw_wr_col < 7'd68)
  else mz_check_pkg::fail("rmt: a_cw_write_free");

  a_cb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && !cb_ready |=> cb_valid && $stable(cb_fields))
  else mz_check_pkg::fail("rmt: a_cb_held");

  // WRITE REQUESTS
  a_wrreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid && !wrreq_ready |=> wrreq_valid && $stable({wrreq_addr, wrreq_beats, wrreq_id, wrreq_tag}))
  else mz_check_pkg::fail("rmt: a_wrreq_held");

  a_wrreq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid |-> wrreq_addr[5:0] == 6'd0 && wrreq_beats != 16'd0 && wrreq_id < 4'd8 &&
      wrreq_tag[15:6] == 10'd0 && wrreq_id[2:0] == wrreq_tag[5:3])
  else mz_check_pkg::fail("rmt: a_wrreq_shape");

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable({wr_data, wr_strb}))
  else mz_check_pkg::fail("rmt: a_wr_held");

  // A partial beat is only the job's last, with whole low bytes written.
  a_wr_strobe_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_strb != 64'd0 && ((wr_strb + 64'd1) & wr_strb) == 64'd0)
  else mz_check_pkg::fail("rmt: a_wr_strobe_prefix");

  a_issued_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wrreq_issued |-> unissued != 6'd0)
  else mz_check_pkg::fail("rmt: a_issued_expected");

  // COMPLETION
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable({done_job, done_rec}))
  else mz_check_pkg::fail("rmt: a_done_held");

  a_done_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !wrreq_valid || wrreq_tag[5:0] != done_job)
  else mz_check_pkg::fail("rmt: a_done_after_issue");

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_rec[7:0] inside {8'd0, 8'd3, 8'd6} && done_rec[63:8] == 56'd0)
  else mz_check_pkg::fail("rmt: a_done_status");

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !wrreq_valid && !wr_valid && !done_valid && tps_full == 2'd0 && cw_free == 2'b11)
  else mz_check_pkg::fail("rmt: a_idle_quiet");

  // The walk takes the first column's length from these fields over the two cycles before its start
  a_walk_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> $stable(walk_fields) && $past($stable(walk_fields)))
  else mz_check_pkg::fail("rmt: a_walk_fields_stable");

endmodule

bind mz_rmt mz_rmt_checker u_rmt_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cw_wr_en    (mz_enc_cw_wr_en_i),
    .cw_wr_buf   (mz_enc_cw_wr_buf_i),
    .cw_wr_col   (mz_enc_cw_wr_col_i),
    .cw_free     (mz_rmt_cw_free_o),
    .cb_valid    (mz_enc_cb_valid_i),
    .cb_ready    (mz_rmt_cb_ready_o),
    .cb_fields   ({
      mz_enc_cb_buf_i,
      mz_enc_cb_job_i,
      mz_enc_cb_cb_i,
      mz_enc_cb_first_i,
      mz_enc_cb_last_i,
      mz_enc_cb_skip_i,
      mz_enc_cb_e_i,
      mz_enc_cb_qm_i,
      mz_enc_cb_rv_i,
      mz_enc_cb_bit_offset_i,
      mz_enc_cb_ncb_i
    }),
    .wrreq_valid (mz_rmt_wrreq_valid_o),
    .wrreq_ready (mz_rmt_wrreq_ready_i),
    .wrreq_addr  (mz_rmt_wrreq_addr_o),
    .wrreq_beats (mz_rmt_wrreq_beats_o),
    .wrreq_id    (mz_rmt_wrreq_id_o),
    .wrreq_tag   (mz_rmt_wrreq_tag_o),
    .wrreq_issued(mz_rmt_wrreq_issued_i),
    .wr_valid    (mz_rmt_wr_valid_o),
    .wr_ready    (mz_rmt_wr_ready_i),
    .wr_data     (mz_rmt_wr_data_o),
    .wr_strb     (mz_rmt_wr_strb_o),
    .done_valid  (mz_rmt_done_valid_o),
    .done_ready  (mz_rmt_done_ready_i),
    .walk_start  (walk_start),
    .walk_fields ({in_zc_q, in_kp_q, in_k_q, in_ncb_q, in_k0_q}),
    .done_job    (mz_rmt_done_job_o),
    .done_rec    (mz_rmt_done_rec_o),
    .tps_full    (tps_full_q),
    .unissued    (u_out.unissued_q),
    .idle        (mz_rmt_idle_o)
);
