// Handshake, write-burst and record assertions for mz_opk.
module mz_opk_checker #(
    parameter int NUM_ENGINES = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_ENGINES-1:0] mz_opk_hb_valid_i,
    input logic [NUM_ENGINES-1:0] mz_opk_hb_ready_o,
    input logic [NUM_ENGINES-1:0] mz_opk_res_valid_i,
    input logic [NUM_ENGINES-1:0] mz_opk_res_ready_o,
    input logic [NUM_ENGINES-1:0] mz_opk_res_aborted_i,
    input logic                   mz_opk_wb_valid_i,
    input logic                   mz_opk_wbt_full_o,
    input logic                   mz_opk_cbw_valid_o,
    input logic                   mz_opk_cbw_ready_i,
    input logic [           48:0] cbw_fields,
    input logic                   mz_opk_cpl_valid_i,
    input logic                   mz_opk_cpl_ready_o,
    input logic [            2:0] mz_opk_cpl_queue_i,
    input logic [            7:0] record_valid_q,
    input logic                   mz_opk_cpl_done_valid_o,
    input logic [            2:0] mz_opk_cpl_done_queue_o,
    input logic                   mz_opk_wrreq_valid_o,
    input logic                   mz_opk_wrreq_ready_i,
    input logic [           63:0] mz_opk_wrreq_addr_o,
    input logic [           15:0] mz_opk_wrreq_beats_o,
    input logic [            3:0] mz_opk_wrreq_id_o,
    input logic [           15:0] mz_opk_wrreq_tag_o,
    input logic                   mz_opk_wr_valid_o,
    input logic                   mz_opk_wr_ready_i,
    input logic [          511:0] mz_opk_wr_data_o,
    input logic [           63:0] mz_opk_wr_strb_o,
    input logic                   mz_opk_wr_last_o,
    input logic                   mz_opk_wrrsp_valid_i,
    input logic [           15:0] mz_opk_wrrsp_tag_i,
    input logic                   mz_opk_wrrsp_err_i,
    input logic [            7:0] context_kept,             // per queue
    input logic [            7:0] record_rewritten_q,       // per queue
    input logic                   pack_push,
    input logic [            3:0] pack_count,
    input logic [NUM_ENGINES-1:0] mz_opk_sor_done_i,
    input logic                   block_locked,
    input logic [NUM_ENGINES-1:0] block_engine,             // one-hot
    input logic                   block_soft_q,
    input logic                   soft_done,
    input logic [NUM_ENGINES-1:0] soft_pending_q,
    input logic [NUM_ENGINES-1:0] soft_seen_q
);

  wire wrreq_fire = mz_opk_wrreq_valid_o && mz_opk_wrreq_ready_i;
  wire wr_fire = mz_opk_wr_valid_o && mz_opk_wr_ready_i;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      mz_opk_hb_ready_o == '0 && mz_opk_res_ready_o == '0 && !mz_opk_cbw_valid_o && !mz_opk_cpl_ready_o && !mz_opk_cpl_done_valid_o &&
      !mz_opk_wrreq_valid_o && !mz_opk_wr_valid_o)
  else mz_check_pkg::fail("opk: a_quiet_in_reset");

  // ENGINES
  a_one_engine_streams :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_opk_hb_ready_o))
  else mz_check_pkg::fail("opk: a_one_engine_streams");

  a_result_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_opk_res_ready_o) && ((mz_opk_res_ready_o & ~mz_opk_res_valid_i) == '0))
  else mz_check_pkg::fail("opk: a_result_taken_once");

  // WRITE REQUESTS
  a_wrreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wrreq_valid_o && !mz_opk_wrreq_ready_i |=> mz_opk_wrreq_valid_o && $stable({mz_opk_wrreq_addr_o, mz_opk_wrreq_beats_o, mz_opk_wrreq_id_o, mz_opk_wrreq_tag_o}))
  else mz_check_pkg::fail("opk: a_wrreq_held");

  a_wrreq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wrreq_valid_o |-> mz_opk_wrreq_addr_o[5:0] == 6'd0 && mz_opk_wrreq_beats_o != 16'd0 && mz_opk_wrreq_id_o < 4'd8)
  else mz_check_pkg::fail("opk: a_wrreq_shape");

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wr_valid_o && !mz_opk_wr_ready_i |=> mz_opk_wr_valid_o && $stable({mz_opk_wr_data_o, mz_opk_wr_strb_o, mz_opk_wr_last_o}))
  else mz_check_pkg::fail("opk: a_wr_held");

  a_wr_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) mz_opk_wr_valid_o |-> mz_opk_wr_strb_o != 64'd0)
  else mz_check_pkg::fail("opk: a_wr_strobed");

  // Beats of a request follow its acceptance, and the last one is the request's beat count.
  int unsigned beats_due;
  int unsigned beats_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_due  <= 0;
      beats_sent <= 0;
    end else begin
      if (wrreq_fire) begin
        beats_due  <= mz_opk_wrreq_beats_o;
        beats_sent <= 0;
      end else if (wr_fire) begin
        beats_sent <= beats_sent + 1;
      end
    end
  end

  a_beat_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) mz_opk_wr_valid_o |-> beats_sent < beats_due)
  else mz_check_pkg::fail("opk: a_beat_after_request");

  a_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wr_valid_o |-> mz_opk_wr_last_o == (beats_sent + 1 == beats_due))
  else mz_check_pkg::fail("opk: a_last_on_count");

  a_no_request_mid_burst :
  assert property (@(posedge clk) disable iff (!rst_n) mz_opk_wrreq_valid_o |-> beats_sent == beats_due)
  else mz_check_pkg::fail("opk: a_no_request_mid_burst");

  // EVENTS AND RECORDS
  a_cbw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_cbw_valid_o && !mz_opk_cbw_ready_i |=> mz_opk_cbw_valid_o && $stable(cbw_fields))
  else mz_check_pkg::fail("opk: a_cbw_held");

  a_wb_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) mz_opk_wb_valid_i |-> !mz_opk_wbt_full_o)
  else mz_check_pkg::fail("opk: a_wb_entry_free");

  a_one_record_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_cpl_valid_i && mz_opk_cpl_ready_o |-> !record_valid_q[mz_opk_cpl_queue_i])
  else mz_check_pkg::fail("opk: a_one_record_per_queue");

  a_done_for_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_cpl_done_valid_o |-> $past(record_valid_q) [mz_opk_cpl_done_queue_o])
  else mz_check_pkg::fail("opk: a_done_for_record");

  // A record write, first or rewrite, belongs to a queue whose record is in flight.
  a_record_write_of_open_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wrreq_valid_o && mz_opk_wrreq_tag_o[15:14] == 2'd2 |->
      record_valid_q[mz_opk_wrreq_tag_o[2:0]] && mz_opk_wrreq_tag_o[13:3] == 11'd0)
  else mz_check_pkg::fail("opk: a_record_write_of_open_queue");

  // CBG CONTEXTS
  // A context request is followed by its queue's record request before any other request, and a
  // record request of a queue that keeps a context, first write or rewrite, follows its context.
  logic       last_context_q;
  logic [2:0] last_queue_q;

  wire        context_request = wrreq_fire && mz_opk_wrreq_tag_o[15:14] == 2'd3;
  wire        record_request = wrreq_fire && mz_opk_wrreq_tag_o[15:14] == 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_context_q <= 1'b0;
      last_queue_q   <= 3'd0;
    end else if (wrreq_fire) begin
      last_context_q <= context_request;
      last_queue_q   <= mz_opk_wrreq_id_o[2:0];
    end
  end

  a_record_follows_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_fire && last_context_q |-> record_request && mz_opk_wrreq_id_o[2:0] == last_queue_q &&
      mz_opk_wrreq_tag_o[2:0] == last_queue_q)
  else mz_check_pkg::fail("opk: a_record_follows_context");

  a_context_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_request && context_kept[mz_opk_wrreq_tag_o[2:0]] |-> last_context_q && last_queue_q == mz_opk_wrreq_tag_o[2:0])
  else mz_check_pkg::fail("opk: a_context_before_record");

  a_context_of_open_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wrreq_valid_o && mz_opk_wrreq_tag_o[15:14] == 2'd3 |->
      record_valid_q[mz_opk_wrreq_id_o[2:0]] && mz_opk_wrreq_tag_o[5:3] == mz_opk_wrreq_id_o[2:0] && mz_opk_wrreq_tag_o[13:6] == 8'd0)
  else mz_check_pkg::fail("opk: a_context_of_open_queue");

  c_context_write :
  cover property (@(posedge clk) disable iff (!rst_n) context_request);

  c_context_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) context_request && record_rewritten_q[mz_opk_wrreq_id_o[2:0]]);

  c_context_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) mz_opk_wrrsp_valid_i && mz_opk_wrrsp_err_i && mz_opk_wrrsp_tag_i[15:14] == 2'd3);

  // SOFT OUTPUT
  // SOR can finish a block's soft output before OPK takes the block's hard bits, while OPK serves
  // another engine. The sticky flag keeps the done pulse until the result is taken, and the status
  // record and the result of a block with SOFT_EN wait for the flag.
  wire [NUM_ENGINES-1:0] result_taken = mz_opk_res_valid_i & mz_opk_res_ready_o;

  a_status_after_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_opk_wrreq_valid_o && mz_opk_wrreq_tag_o[15:14] == 2'd1 && block_soft_q |-> soft_done)
  else mz_check_pkg::fail("opk: a_status_after_soft");

  a_result_after_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_taken & ~mz_opk_res_aborted_i) != '0 && block_soft_q |-> soft_done)
  else mz_check_pkg::fail("opk: a_result_after_soft");

  a_soft_seen_until_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> soft_seen_q == $past((soft_seen_q | mz_opk_sor_done_i) & ~result_taken))
  else mz_check_pkg::fail($sformatf("opk: a_soft_seen_until_result, seen %b", soft_seen_q));

  // One pulse a block, so a flag never holds the pulses of two blocks.
  a_one_soft_done_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) (mz_opk_sor_done_i & (soft_seen_q | result_taken)) == '0)
  else mz_check_pkg::fail($sformatf("opk: a_one_soft_done_per_block, done %b", mz_opk_sor_done_i));

  c_soft_done_before_hard_bits :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mz_opk_sor_done_i & mz_opk_hb_valid_i & ~soft_pending_q & ~(block_locked ? block_engine : '0)) != '0);

  c_soft_block_pending :
  cover property (@(posedge clk) disable iff (!rst_n) soft_pending_q != '0 && mz_opk_hb_ready_o != '0);

  a_pack_room :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> pack_count < 4'd4)
  else mz_check_pkg::fail("opk: a_pack_room");

  // COVER
  c_data_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) mz_opk_wr_valid_o && !mz_opk_wr_ready_i && !mz_opk_wr_last_o);

  c_two_records :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(record_valid_q) >= 2);

endmodule

bind mz_opk mz_opk_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_opk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mz_opk_hb_valid_i(mz_opk_hb_valid_i),
    .mz_opk_hb_ready_o(mz_opk_hb_ready_o),
    .mz_opk_res_valid_i(mz_opk_res_valid_i),
    .mz_opk_res_ready_o(mz_opk_res_ready_o),
    .mz_opk_res_aborted_i(mz_opk_res_aborted_i),
    .mz_opk_wb_valid_i(mz_opk_wb_valid_i),
    .mz_opk_wbt_full_o(u_wbt.mz_opk_wbt_full_o),
    .mz_opk_cbw_valid_o(mz_opk_cbw_valid_o),
    .mz_opk_cbw_ready_i(mz_opk_cbw_ready_i),
    .cbw_fields({
      mz_opk_cbw_job_o,
      mz_opk_cbw_cb_o,
      mz_opk_cbw_pass_o,
      mz_opk_cbw_iter_o,
      mz_opk_cbw_fallback_o,
      mz_opk_cbw_aborted_o,
      mz_opk_cbw_tbcrc_o
    }),
    .mz_opk_cpl_valid_i(mz_opk_cpl_valid_i),
    .mz_opk_cpl_ready_o(mz_opk_cpl_ready_o),
    .mz_opk_cpl_queue_i(mz_opk_cpl_queue_i),
    .record_valid_q(record_valid_q),
    .mz_opk_cpl_done_valid_o(mz_opk_cpl_done_valid_o),
    .mz_opk_cpl_done_queue_o(mz_opk_cpl_done_queue_o),
    .mz_opk_sor_done_i(mz_opk_sor_done_i),
    .block_locked(block_state_q != BP_IDLE),
    .block_engine(NUM_ENGINES'(1) << block_engine_q),
    .block_soft_q(block_soft_q),
    .soft_done(soft_done),
    .soft_pending_q(soft_pending_q),
    .soft_seen_q(soft_seen_q),
    .mz_opk_wrreq_valid_o(mz_opk_wrreq_valid_o),
    .mz_opk_wrreq_ready_i(mz_opk_wrreq_ready_i),
    .mz_opk_wrreq_addr_o(mz_opk_wrreq_addr_o),
    .mz_opk_wrreq_beats_o(mz_opk_wrreq_beats_o),
    .mz_opk_wrreq_id_o(mz_opk_wrreq_id_o),
    .mz_opk_wrreq_tag_o(mz_opk_wrreq_tag_o),
    .mz_opk_wr_valid_o(mz_opk_wr_valid_o),
    .mz_opk_wr_ready_i(mz_opk_wr_ready_i),
    .mz_opk_wr_data_o(mz_opk_wr_data_o),
    .mz_opk_wr_strb_o(mz_opk_wr_strb_o),
    .mz_opk_wr_last_o(mz_opk_wr_last_o),
    .mz_opk_wrrsp_valid_i(mz_opk_wrrsp_valid_i),
    .mz_opk_wrrsp_tag_i(mz_opk_wrrsp_tag_i),
    .mz_opk_wrrsp_err_i(mz_opk_wrrsp_err_i),
    .context_kept(u_ctx.valid_q),
    .record_rewritten_q(record_rewritten_q),
    .pack_push(u_pack.beat_push),
    .pack_count({1'b0, u_pack.fifo_count})
);
