// Ingress, pool and engine-start assertions for mz_dsp.
module mz_dsp_checker #(
    parameter int NUM_ENGINES = 2,
    parameter int CBP_W = 464
) (
    input logic                         clk,
    input logic                         rst_n,
    // PORTS
    input logic                         mz_dsp_job_valid_i,
    input logic [                  5:0] mz_dsp_job_id_i,
    input logic [                  7:0] mz_dsp_job_err_i,
    input logic [                  1:0] job_op,
    input logic [                  7:0] mz_dsp_job_sched_i,
    input logic                         s_axis_llr_tvalid,
    input logic                         s_axis_llr_tready,
    input logic                         s_axis_llr_tlast,
    input logic [                  7:0] s_axis_llr_tuser,
    input logic                         mz_dsp_held_o,
    input logic                         mz_dsp_closed_o,
    input logic                         mz_dsp_stop_i,
    input logic [                  7:0] mz_dsp_abort_i,
    input logic                         mz_dsp_cbq_valid_o,
    input logic                         mz_dsp_cbq_ready_i,
    input logic [                  5:0] mz_dsp_cbq_job_o,
    input logic [                  7:0] mz_dsp_cbq_cb_o,
    input logic                         mz_dsp_cbp_valid_i,
    input logic                         mz_dsp_cbp_ready_o,
    input logic [            CBP_W-1:0] mz_dsp_cbp_prm_i,
    input logic                         mz_dsp_rx_valid_o,
    input logic                         mz_dsp_rx_ready_i,
    input logic                         mz_dsp_cb_done_valid_i,
    input logic [                  2:0] mz_dsp_cb_done_buf_i,
    input logic                         mz_dsp_ib_wr_en_i,
    input logic [                  2:0] mz_dsp_ib_wr_buf_i,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_valid_o,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_cmd_ready_i,
    input logic [NUM_ENGINES*CBP_W-1:0] mz_dsp_eng_prm_o,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_res_valid_i,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_res_ready_i,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_ib_rd_en_i,
    input logic [      NUM_ENGINES-1:0] mz_dsp_eng_abort_o,
    input logic                         mz_dsp_drop_valid_o,
    input logic [                  7:0] mz_dsp_drain_valid_o,
    input logic [                127:0] mz_dsp_drain_count_o,
    // INTERNALS
    input logic [                  2:0] ing_state,
    input logic                         claim,
    input logic [                  2:0] claim_buf,
    input logic [                  2:0] claim_queue,
    input logic [    2*NUM_ENGINES-1:0] buf_free,
    input logic [    2*NUM_ENGINES-1:0] buf_ready,
    input logic [    2*NUM_ENGINES-1:0] mz_dsp_sch_buf_run_o,
    input logic [    2*NUM_ENGINES-1:0] buf_low,
    input logic [    2*NUM_ENGINES-1:0] start_want,
    input logic [    2*NUM_ENGINES-1:0] start_older,
    input logic [    2*NUM_ENGINES-1:0] q0_ready,
    input logic                         start,
    input logic [                  2:0] start_queue,
    input logic [      NUM_ENGINES-1:0] eng_busy,
    input logic [      NUM_ENGINES-1:0] eng_idle,
    input logic [    NUM_ENGINES*3-1:0] mz_dsp_sch_eng_buf_o,
    input logic [  2*NUM_ENGINES*2-1:0] mz_dsp_sch_buf_eng_o,
    input logic [                  2:0] start_buf
);

`include "mz_defs.vh"

  localparam int BUFFERS = 2 * NUM_ENGINES;
  localparam logic [2:0] ST_STREAM = 3'd4;
  localparam logic [2:0] ST_DROP = 3'd5;
  localparam logic [2:0] ST_DISCARD = 3'd6;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axis_llr_tready && !mz_dsp_cbq_valid_o && !mz_dsp_rx_valid_o && mz_dsp_eng_cmd_valid_o == '0 && !mz_dsp_drop_valid_o && mz_dsp_drain_valid_o == 8'd0)
  else mz_check_pkg::fail("dsp: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_llr_tready,
        mz_dsp_held_o,
        mz_dsp_closed_o,
        mz_dsp_cbq_valid_o,
        mz_dsp_cbp_ready_o,
        mz_dsp_rx_valid_o,
        mz_dsp_eng_cmd_valid_o,
        mz_dsp_eng_abort_o,
                   mz_dsp_drop_valid_o, mz_dsp_drain_valid_o}))
  else mz_check_pkg::fail("dsp: a_known_controls");

  // INGRESS
  a_stream_source_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid && $stable(
      s_axis_llr_tuser
  ))
  else mz_check_pkg::fail("dsp: a_stream_source_rule");

  a_accept_only_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_llr_tready |-> ing_state inside {ST_STREAM, ST_DROP, ST_DISCARD})
  else mz_check_pkg::fail("dsp: a_accept_only_matched");

  a_closed_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dsp_closed_o |-> !s_axis_llr_tready && !mz_dsp_held_o)
  else mz_check_pkg::fail("dsp: a_closed_takes_nothing");

  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n) mz_dsp_rx_valid_o && !mz_dsp_rx_ready_i |=> mz_dsp_rx_valid_o)
  else mz_check_pkg::fail("dsp: a_rx_held");

  a_cbq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_cbq_valid_o && !mz_dsp_cbq_ready_i |=> mz_dsp_cbq_valid_o && $stable(
      {mz_dsp_cbq_job_o, mz_dsp_cbq_cb_o}
  ))
  else mz_check_pkg::fail("dsp: a_cbq_held");

  // The match takes the mz_dsp_abort_i level registered, two cycles before the request. The delayed
  // levels are indexed by the current job, because $past of an indexed level delays the index too.
  logic [7:0] abort_d1, abort_d2;
  always_ff @(posedge clk) begin
    abort_d1 <= mz_dsp_abort_i;
    abort_d2 <= abort_d1;
  end

  a_cbq_of_open_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(mz_dsp_cbq_valid_o) |-> !abort_d2[mz_dsp_cbq_job_o[5:3]])
  else mz_check_pkg::fail("dsp: a_cbq_of_open_queue");

  // SCHEDULED BLOCKS
  // A job's requests name j = 0 to C' - 1 in order, and each answer names the job asked for and a
  // block r at or above j, because the scheduled blocks are taken in r order.
  int unsigned job_blocks[64];
  int unsigned next_j[64];
  logic [5:0]  asked_job;
  logic [7:0]  asked_j;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int job = 0; job < 64; job++) begin
        job_blocks[job] <= 0;
        next_j[job]     <= 0;
      end
      asked_job <= 6'd0;
      asked_j   <= 8'd0;
    end else begin
      if (mz_dsp_cbq_valid_o && mz_dsp_cbq_ready_i) begin
        next_j[mz_dsp_cbq_job_o] <= next_j[mz_dsp_cbq_job_o] + 1;
        asked_job       <= mz_dsp_cbq_job_o;
        asked_j         <= mz_dsp_cbq_cb_o;
      end
      if (mz_dsp_job_valid_i) begin
        job_blocks[mz_dsp_job_id_i] <= mz_dsp_job_sched_i;
        next_j[mz_dsp_job_id_i]     <= 0;
      end
    end
  end

  a_cbq_j_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_cbq_valid_o && mz_dsp_cbq_ready_i |-> mz_dsp_cbq_cb_o == next_j[mz_dsp_cbq_job_o] && mz_dsp_cbq_cb_o < job_blocks[mz_dsp_cbq_job_o])
  else mz_check_pkg::fail($sformatf("dsp: a_cbq_j_in_order, job %0d j %0d, expected j %0d of %0d",
                   mz_dsp_cbq_job_o,
                   mz_dsp_cbq_cb_o,
                   next_j[mz_dsp_cbq_job_o],
                   job_blocks[mz_dsp_cbq_job_o]
                   ));

  a_cbp_of_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_cbp_valid_i && mz_dsp_cbp_ready_o |-> mz_dsp_cbp_prm_i[MZ_P_JOB+:6] == asked_job && mz_dsp_cbp_prm_i[MZ_P_CB+:8] >= asked_j)
  else mz_check_pkg::fail("dsp: a_cbp_of_request");

  c_cbg_code_drains :
  cover property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_job_valid_i && job_op == MZ_OP_DECODE && mz_dsp_job_err_i inside {[MZ_DE_CBG_MAX:MZ_DE_CBG_EA_COUNT]});

  // DRAIN TABLE
  for (genvar entry = 0; entry < 8; entry++) begin : g_drain
    a_live_entry_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_dsp_drain_valid_o[entry] |-> mz_dsp_drain_count_o[entry*16+:16] != 16'd0)
    else mz_check_pkg::fail("dsp: a_live_entry_counts");
  end

  // POOL
  // Queues other than 0 never hold the last buffer, so a queue-0 block always finds one.
  a_reserved_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(buf_low) <= BUFFERS - 1)
  else mz_check_pkg::fail("dsp: a_reserved_buffer");

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> buf_free[claim_buf] && (claim_queue == 3'd0 || $countones(buf_low) < BUFFERS - 1))
  else mz_check_pkg::fail("dsp: a_claim_free");

  a_done_of_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_cb_done_valid_i |-> !buf_free[mz_dsp_cb_done_buf_i] && !buf_ready[mz_dsp_cb_done_buf_i] && !mz_dsp_sch_buf_run_o[mz_dsp_cb_done_buf_i])
  else mz_check_pkg::fail("dsp: a_done_of_claimed");

  a_write_to_receiving :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dsp_ib_wr_en_i |-> !buf_free[mz_dsp_ib_wr_buf_i] && !buf_ready[mz_dsp_ib_wr_buf_i] && !mz_dsp_sch_buf_run_o[mz_dsp_ib_wr_buf_i])
  else mz_check_pkg::fail("dsp: a_write_to_receiving");

  // ENGINES
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_eng
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_dsp_eng_cmd_valid_o[engine] && !mz_dsp_eng_cmd_ready_i[engine] |=> mz_dsp_eng_cmd_valid_o[engine] &&
        $stable(mz_dsp_eng_prm_o[engine*CBP_W+:CBP_W]))
    else mz_check_pkg::fail("dsp: a_cmd_held");

    a_result_of_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_dsp_eng_res_valid_i[engine] && mz_dsp_eng_res_ready_i[engine] |-> eng_busy[engine])
    else mz_check_pkg::fail("dsp: a_result_of_busy");

    a_reads_of_busy :
    assert property (@(posedge clk) disable iff (!rst_n) mz_dsp_eng_ib_rd_en_i[engine] |-> eng_busy[engine])
    else mz_check_pkg::fail("dsp: a_reads_of_busy");

    a_abort_of_busy :
    assert property (@(posedge clk) disable iff (!rst_n) mz_dsp_eng_abort_o[engine] |-> eng_busy[engine])
    else mz_check_pkg::fail("dsp: a_abort_of_busy");
  end

  // START ORDER
  // A block starts only when no older block of its queue waits, and never ahead of a waiting
  // queue-0 block, which keeps blocks of a queue in arrival order across the engines.
  a_oldest_of_queue :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_older == '0)
  else mz_check_pkg::fail("dsp: a_oldest_of_queue");

  a_queue0_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && start_queue != 3'd0 |-> q0_ready == '0)
  else mz_check_pkg::fail("dsp: a_queue0_first");

  // OWNERSHIP
  // An engine that is not idle owns exactly one running buffer, no two engines share one, and
  // every running buffer has its engine. At most one command starts in a cycle.
  logic [NUM_ENGINES-1:0] cmd_valid_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_valid_d <= '0;
    else cmd_valid_d <= mz_dsp_eng_cmd_valid_o;
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_dsp_eng_cmd_valid_o & ~cmd_valid_d))
  else mz_check_pkg::fail("dsp: a_one_grant");

  a_start_of_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> buf_ready[start_buf])
  else mz_check_pkg::fail("dsp: a_start_of_ready");

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_owner
    a_engine_owns_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !eng_idle[engine] |-> mz_dsp_sch_eng_buf_o[engine*3+:3] < BUFFERS && mz_dsp_sch_buf_run_o[mz_dsp_sch_eng_buf_o[engine*3+:3]] &&
                              mz_dsp_sch_buf_eng_o[mz_dsp_sch_eng_buf_o[engine*3+:3]*2+:2] == engine)
    else mz_check_pkg::fail("dsp: a_engine_owns_buffer");

    for (genvar peer = 0; peer < NUM_ENGINES; peer++) begin : g_peer
      if (peer != engine) begin : g_other
        a_buffer_not_shared :
        assert property (@(posedge clk) disable iff (!rst_n)
            !eng_idle[engine] && !eng_idle[peer] |-> mz_dsp_sch_eng_buf_o[engine*3+:3] != mz_dsp_sch_eng_buf_o[peer*3+:3])
        else mz_check_pkg::fail("dsp: a_buffer_not_shared");
      end
    end
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_run
    logic [NUM_ENGINES-1:0] holder;

    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_holder
      assign holder[engine] = !eng_idle[engine] && mz_dsp_sch_eng_buf_o[engine*3+:3] == buffer;
    end

    a_running_buffer_owned :
    assert property (@(posedge clk) disable iff (!rst_n) mz_dsp_sch_buf_run_o[buffer] |-> holder != '0)
    else mz_check_pkg::fail("dsp: a_running_buffer_owned");
  end

  // COVER
  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) mz_dsp_held_o);
  c_drop : cover property (@(posedge clk) disable iff (!rst_n) mz_dsp_drop_valid_o);
  c_all_buffers : cover property (@(posedge clk) disable iff (!rst_n) buf_free == '0);
  c_engine_abort :
  cover property (@(posedge clk) disable iff (!rst_n) |mz_dsp_eng_abort_o);

endmodule

bind mz_dsp mz_dsp_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .CBP_W      (CBP_W)
) u_dsp_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mz_dsp_job_valid_i    (mz_dsp_job_valid_i),
    .mz_dsp_job_id_i       (mz_dsp_job_id_i),
    .mz_dsp_job_err_i      (mz_dsp_job_err_i),
    .job_op                (mz_dsp_job_desc_i[MZ_D_OP+:2]),
    .mz_dsp_job_sched_i    (mz_dsp_job_sched_i),
    .s_axis_llr_tvalid     (s_axis_llr_tvalid),
    .s_axis_llr_tready     (s_axis_llr_tready),
    .s_axis_llr_tlast      (s_axis_llr_tlast),
    .s_axis_llr_tuser      (s_axis_llr_tuser),
    .mz_dsp_held_o         (mz_dsp_held_o),
    .mz_dsp_closed_o       (mz_dsp_closed_o),
    .mz_dsp_stop_i         (mz_dsp_stop_i),
    .mz_dsp_abort_i        (mz_dsp_abort_i),
    .mz_dsp_cbq_valid_o    (mz_dsp_cbq_valid_o),
    .mz_dsp_cbq_ready_i    (mz_dsp_cbq_ready_i),
    .mz_dsp_cbq_job_o      (mz_dsp_cbq_job_o),
    .mz_dsp_cbq_cb_o       (mz_dsp_cbq_cb_o),
    .mz_dsp_cbp_valid_i    (mz_dsp_cbp_valid_i),
    .mz_dsp_cbp_ready_o    (mz_dsp_cbp_ready_o),
    .mz_dsp_cbp_prm_i      (mz_dsp_cbp_prm_i),
    .mz_dsp_rx_valid_o     (mz_dsp_rx_valid_o),
    .mz_dsp_rx_ready_i     (mz_dsp_rx_ready_i),
    .mz_dsp_cb_done_valid_i(mz_dsp_cb_done_valid_i),
    .mz_dsp_cb_done_buf_i  (mz_dsp_cb_done_buf_i),
    .mz_dsp_ib_wr_en_i     (mz_dsp_ib_wr_en_i),
    .mz_dsp_ib_wr_buf_i    (mz_dsp_ib_wr_buf_i),
    .mz_dsp_eng_cmd_valid_o(mz_dsp_eng_cmd_valid_o),
    .mz_dsp_eng_cmd_ready_i(mz_dsp_eng_cmd_ready_i),
    .mz_dsp_eng_prm_o      (mz_dsp_eng_prm_o),
    .mz_dsp_eng_res_valid_i(mz_dsp_eng_res_valid_i),
    .mz_dsp_eng_res_ready_i(mz_dsp_eng_res_ready_i),
    .mz_dsp_eng_ib_rd_en_i (mz_dsp_eng_ib_rd_en_i),
    .mz_dsp_eng_abort_o    (mz_dsp_eng_abort_o),
    .mz_dsp_drop_valid_o   (mz_dsp_drop_valid_o),
    .mz_dsp_drain_valid_o  (mz_dsp_drain_valid_o),
    .mz_dsp_drain_count_o  (mz_dsp_drain_count_o),
    .ing_state             (u_ing.state_q),
    .claim                 (claim),
    .claim_buf             (claim_buf),
    .claim_queue           (claim_queue),
    .buf_free              (u_sch.is_free),
    .buf_ready             (u_sch.is_ready),
    .mz_dsp_sch_buf_run_o  (u_sch.mz_dsp_sch_buf_run_o),
    .buf_low               (u_sch.is_low),
    .start_want            (u_sch.start_want),
    .start_older           (u_sch.start_older),
    .q0_ready              (u_sch.q0_ready),
    .start                 (u_sch.start),
    .start_queue           (u_sch.queue_pick[2:0]),
    .eng_busy              (u_sch.eng_busy),
    .eng_idle              (u_sch.eng_idle),
    .mz_dsp_sch_eng_buf_o  (u_sch.mz_dsp_sch_eng_buf_o),
    .mz_dsp_sch_buf_eng_o  (u_sch.mz_dsp_sch_buf_eng_o),
    .start_buf             (u_sch.start_buf)
);
