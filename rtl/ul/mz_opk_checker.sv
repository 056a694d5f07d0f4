// Handshake, write-burst and record assertions for mz_opk.
module mz_opk_checker #(
    parameter int NUM_ENGINES = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_ENGINES-1:0] hb_valid,
    input logic [NUM_ENGINES-1:0] hb_ready,
    input logic [NUM_ENGINES-1:0] res_valid,
    input logic [NUM_ENGINES-1:0] res_ready,
    input logic                   wb_valid,
    input logic                   wb_full,
    input logic                   cbw_valid,
    input logic                   cbw_ready,
    input logic [           48:0] cbw_fields,
    input logic                   cpl_valid,
    input logic                   cpl_ready,
    input logic [            2:0] cpl_queue,
    input logic [            7:0] record_valid,
    input logic                   cpl_done_valid,
    input logic [            2:0] cpl_done_queue,
    input logic                   wrreq_valid,
    input logic                   wrreq_ready,
    input logic [           63:0] wrreq_addr,
    input logic [           15:0] wrreq_beats,
    input logic [            3:0] wrreq_id,
    input logic [           15:0] wrreq_tag,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [          511:0] wr_data,
    input logic [           63:0] wr_strb,
    input logic                   wr_last,
    input logic                   wrrsp_valid,
    input logic [           15:0] wrrsp_tag,
    input logic                   wrrsp_err,
    input logic [            7:0] context_kept,      // per queue
    input logic [            7:0] record_rewritten,  // per queue
    input logic                   pack_push,
    input logic [            3:0] pack_count,
    input logic [NUM_ENGINES-1:0] sor_done,
    input logic                   block_locked,
    input logic [NUM_ENGINES-1:0] block_engine,  // one-hot
    input logic                   block_soft,
    input logic                   soft_done,
    input logic [NUM_ENGINES-1:0] soft_pending
);

  wire wrreq_fire = wrreq_valid && wrreq_ready;
  wire wr_fire = wr_valid && wr_ready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      hb_ready == '0 && res_ready == '0 && !cbw_valid && !cpl_ready && !cpl_done_valid &&
      !wrreq_valid && !wr_valid)
  else mz_check_pkg::fail("opk: a_quiet_in_reset");

  // ENGINES
  a_one_engine_streams :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hb_ready))
  else mz_check_pkg::fail("opk: a_one_engine_streams");

  a_result_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_ready) && ((res_ready & ~res_valid) == '0))
  else mz_check_pkg::fail("opk: a_result_taken_once");

  // WRITE REQUESTS
  a_wrreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid && !wrreq_ready |=> wrreq_valid && $stable({wrreq_addr, wrreq_beats, wrreq_id, wrreq_tag}))
  else mz_check_pkg::fail("opk: a_wrreq_held");

  a_wrreq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid |-> wrreq_addr[5:0] == 6'd0 && wrreq_beats != 16'd0 && wrreq_id < 4'd8)
  else mz_check_pkg::fail("opk: a_wrreq_shape");

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable({wr_data, wr_strb, wr_last}))
  else mz_check_pkg::fail("opk: a_wr_held");

  a_wr_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_strb != 64'd0)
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
        beats_due  <= wrreq_beats;
        beats_sent <= 0;
      end else if (wr_fire) begin
        beats_sent <= beats_sent + 1;
      end
    end
  end

  a_beat_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> beats_sent < beats_due)
  else mz_check_pkg::fail("opk: a_beat_after_request");

  a_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_last == (beats_sent + 1 == beats_due))
  else mz_check_pkg::fail("opk: a_last_on_count");

  a_no_request_mid_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wrreq_valid |-> beats_sent == beats_due)
  else mz_check_pkg::fail("opk: a_no_request_mid_burst");

  // EVENTS AND RECORDS
  a_cbw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbw_valid && !cbw_ready |=> cbw_valid && $stable(cbw_fields))
  else mz_check_pkg::fail("opk: a_cbw_held");

  a_wb_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !wb_full)
  else mz_check_pkg::fail("opk: a_wb_entry_free");

  a_one_record_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_ready |-> !record_valid[cpl_queue])
  else mz_check_pkg::fail("opk: a_one_record_per_queue");

  a_done_for_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done_valid |-> $past(record_valid) [cpl_done_queue])
  else mz_check_pkg::fail("opk: a_done_for_record");

  // A record write, first or rewrite, belongs to a queue whose record is in flight.
  a_record_write_of_open_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid && wrreq_tag[15:14] == 2'd2 |->
      record_valid[wrreq_tag[2:0]] && wrreq_tag[13:3] == 11'd0)
  else mz_check_pkg::fail("opk: a_record_write_of_open_queue");

  // CBG CONTEXTS
  // A context request is followed by its queue's record request before any other request, and a
  // record request of a queue that keeps a context, first write or rewrite, follows its context.
  logic       last_context_q;
  logic [2:0] last_queue_q;

  wire        context_request = wrreq_fire && wrreq_tag[15:14] == 2'd3;
  wire        record_request = wrreq_fire && wrreq_tag[15:14] == 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_context_q <= 1'b0;
      last_queue_q   <= 3'd0;
    end else if (wrreq_fire) begin
      last_context_q <= context_request;
      last_queue_q   <= wrreq_id[2:0];
    end
  end

  a_record_follows_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_fire && last_context_q |-> record_request && wrreq_id[2:0] == last_queue_q &&
      wrreq_tag[2:0] == last_queue_q)
  else mz_check_pkg::fail("opk: a_record_follows_context");

  a_context_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_request && context_kept[wrreq_tag[2:0]] |-> last_context_q && last_queue_q == wrreq_tag[2:0])
  else mz_check_pkg::fail("opk: a_context_before_record");

  a_context_of_open_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid && wrreq_tag[15:14] == 2'd3 |->
      record_valid[wrreq_id[2:0]] && wrreq_tag[5:3] == wrreq_id[2:0] && wrreq_tag[13:6] == 8'd0)
  else mz_check_pkg::fail("opk: a_context_of_open_queue");

  c_context_write :
  cover property (@(posedge clk) disable iff (!rst_n) context_request);

  c_context_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) context_request && record_rewritten[wrreq_id[2:0]]);

  c_context_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) wrrsp_valid && wrrsp_err && wrrsp_tag[15:14] == 2'd3);

  // SOFT OUTPUT
  // The status record of a block with SOFT_EN is requested only after SOR has issued the block's
  // last soft-output request. SOR reports that only for an engine whose hard bits OPK has taken,
  // so the engine is the locked one or has its block pending.
  a_status_after_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrreq_valid && wrreq_tag[15:14] == 2'd1 && block_soft |-> soft_done)
  else mz_check_pkg::fail("opk: a_status_after_soft");

  a_soft_done_after_hard_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sor_done & ~soft_pending & ~(block_locked ? block_engine : '0)) == '0)
  else mz_check_pkg::fail($sformatf("opk: a_soft_done_after_hard_bits, done %b", sor_done));

  c_soft_block_pending :
  cover property (@(posedge clk) disable iff (!rst_n) soft_pending != '0 && hb_ready != '0);

  a_pack_room :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> pack_count < 4'd4)
  else mz_check_pkg::fail("opk: a_pack_room");

  // COVER
  c_data_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready && !wr_last);

  c_two_records :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(record_valid) >= 2);

endmodule

bind mz_opk mz_opk_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_opk_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .hb_valid      (mz_opk_hb_valid_i),
    .hb_ready      (mz_opk_hb_ready_o),
    .res_valid     (mz_opk_res_valid_i),
    .res_ready     (mz_opk_res_ready_o),
    .wb_valid      (mz_opk_wb_valid_i),
    .wb_full       (u_wbt.mz_opk_wbt_full_o),
    .cbw_valid     (mz_opk_cbw_valid_o),
    .cbw_ready     (mz_opk_cbw_ready_i),
    .cbw_fields    ({
      mz_opk_cbw_job_o,
      mz_opk_cbw_cb_o,
      mz_opk_cbw_pass_o,
      mz_opk_cbw_iter_o,
      mz_opk_cbw_fallback_o,
      mz_opk_cbw_aborted_o,
      mz_opk_cbw_tbcrc_o
    }),
    .cpl_valid     (mz_opk_cpl_valid_i),
    .cpl_ready     (mz_opk_cpl_ready_o),
    .cpl_queue     (mz_opk_cpl_queue_i),
    .record_valid  (record_valid_q),
    .cpl_done_valid(mz_opk_cpl_done_valid_o),
    .cpl_done_queue(mz_opk_cpl_done_queue_o),
    .sor_done      (mz_opk_sor_done_i),
    .block_locked  (block_state_q != BP_IDLE),
    .block_engine  (NUM_ENGINES'(1) << block_engine_q),
    .block_soft    (block_soft_q),
    .soft_done     (soft_done),
    .soft_pending  (soft_pending_q),
    .wrreq_valid   (mz_opk_wrreq_valid_o),
    .wrreq_ready   (mz_opk_wrreq_ready_i),
    .wrreq_addr    (mz_opk_wrreq_addr_o),
    .wrreq_beats   (mz_opk_wrreq_beats_o),
    .wrreq_id      (mz_opk_wrreq_id_o),
    .wrreq_tag     (mz_opk_wrreq_tag_o),
    .wr_valid      (mz_opk_wr_valid_o),
    .wr_ready      (mz_opk_wr_ready_i),
    .wr_data       (mz_opk_wr_data_o),
    .wr_strb       (mz_opk_wr_strb_o),
    .wr_last       (mz_opk_wr_last_o),
    .wrrsp_valid   (mz_opk_wrrsp_valid_i),
    .wrrsp_tag     (mz_opk_wrrsp_tag_i),
    .wrrsp_err     (mz_opk_wrrsp_err_i),
    .context_kept  (u_ctx.valid_q),
    .record_rewritten(record_rewritten_q),
    .pack_push     (u_pack.beat_push),
    .pack_count    ({1'b0, u_pack.fifo_count})
);
