// Assertions on the decoder control unit, bound into every mz_dct.
module mz_dct_checker #(
    parameter integer APP_DEPTH = 68,
    parameter integer APP_AW = 7,
    parameter integer Q_BANKS = 3,
    parameter integer SH_W = 9
) (
    input wire clk,
    input wire rst_n,

    // command and result
    input wire         mz_eng_cmd_valid_i,
    input wire         mz_dct_cmd_ready_o,
    input wire [ 73:0] command,
    input wire         mz_dct_res_valid_o,
    input wire         mz_eng_res_ready_i,
    input wire [108:0] result,

    // hard bits at the port
    input wire         mz_ddp_hb_valid_i,
    input wire         mz_eng_hb_ready_i,
    input wire [127:0] mz_ddp_hb_data_i,
    input wire [  7:0] mz_ddp_hb_nbits_i,
    input wire         mz_ddp_hb_last_i,

    // schedule
    input wire [APP_DEPTH-1:0] pend_q,
    input wire                 decode_issue,
    input wire                 issue,
    input wire                 head_valid,
    input wire [   APP_AW-1:0] head_addr,
    input wire                 write_issue,
    input wire [   APP_AW-1:0] write_addr,
    input wire                 mz_dct_wr_en_o,
    input wire                 mz_dct_ld_en_o,
    input wire [          2:0] open_q,
    input wire                 iter_begin,
    input wire [          7:0] iter_started_q,
    input wire [          7:0] cmd_max_iter_q,
    input wire [          3:0] state_q,

    // early decision
    input wire            fallback,
    input wire            end_limit,
    input wire            end_crc,
    input wire [SH_W-1:0] decide_count,
    input wire [SH_W-1:0] reenable_count
);

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_SETUP = 4'd1;
  localparam [2:0] OPEN_MAX = Q_BANKS[2:0];

  // HANDSHAKES
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_cmd_valid_i && !mz_dct_cmd_ready_o |=> mz_eng_cmd_valid_i && $stable(
      command
  ))
  else mz_check_pkg::fail("dct: command withdrawn or changed before it was accepted");

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_res_valid_o && !mz_eng_res_ready_i |=> mz_dct_res_valid_o && $stable(
      result
  ))
  else mz_check_pkg::fail("dct: result withdrawn or changed while stalled");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_ddp_hb_valid_i && !mz_eng_hb_ready_i |=> mz_ddp_hb_valid_i &&
      $stable(
      {mz_ddp_hb_data_i, mz_ddp_hb_nbits_i, mz_ddp_hb_last_i}
  ))
  else mz_check_pkg::fail("dct: hard-bit beat withdrawn or changed while stalled");

  // SCOREBOARD
  a_read_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) decode_issue |-> !pend_q[head_addr])
  else mz_check_pkg::fail($sformatf("dct: read of word %0d passes its pending write", head_addr));

  a_write_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) write_issue |-> pend_q[write_addr])
  else mz_check_pkg::fail($sformatf("dct: write of word %0d that no read made pending", write_addr));

  a_no_read_of_written :
  assert property (@(posedge clk) disable iff (!rst_n) decode_issue && write_issue |-> head_addr != write_addr)
  else mz_check_pkg::fail($sformatf("dct: read and write of word %0d in one cycle", head_addr));

  // ONE READ AND ONE WRITE A CYCLE
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mz_dct_wr_en_o && mz_dct_ld_en_o))
  else mz_check_pkg::fail("dct: decode write and load write in one cycle");

  a_issue_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> head_valid)
  else mz_check_pkg::fail("dct: read issued with an empty edge queue");

  // PHASE 2 ORDER
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= OPEN_MAX)
  else mz_check_pkg::fail($sformatf("dct: %0d sub-layers open, more than the Q banks", open_q));

  // ITERATION CAP
  a_iter_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != S_IDLE && state_q != S_SETUP && cmd_max_iter_q != 8'd0 |-> iter_started_q <= cmd_max_iter_q)
  else mz_check_pkg::fail($sformatf("dct: %0d iterations started, cap %0d", iter_started_q, cmd_max_iter_q));

  a_iter_begin_cap :
  assert property (@(posedge clk) disable iff (!rst_n) iter_begin |-> iter_started_q < cmd_max_iter_q)
  else mz_check_pkg::fail("dct: iteration started at the cap");

  // EVENTS
  // Counted here for the testbenches, which read them by hierarchical reference at the end of a test.
  // The lane counts of a write come two cycles after it.
  integer       ed_decide_events;
  integer       ed_reenable_events;
  integer       ed_fallback_events;
  integer       ed_limit_events;
  integer       ed_crc_fallback_events;
  reg           fallback_q;
  reg     [2:1] count_valid_q;

  initial begin
    ed_decide_events = 0;
    ed_reenable_events = 0;
    ed_fallback_events = 0;
    ed_limit_events = 0;
    ed_crc_fallback_events = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fallback_q    <= 1'b0;
      count_valid_q <= 2'd0;
    end else begin
      fallback_q    <= fallback;
      count_valid_q <= {count_valid_q[1], write_issue};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (count_valid_q[2]) begin
        ed_decide_events   <= ed_decide_events + {{(32 - SH_W) {1'b0}}, decide_count};
        ed_reenable_events <= ed_reenable_events + {{(32 - SH_W) {1'b0}}, reenable_count};
      end
      if (fallback && !fallback_q) begin
        ed_fallback_events <= ed_fallback_events + 1;
      end
      if (end_limit) begin
        ed_limit_events <= ed_limit_events + 1;
      end
      if (end_crc) begin
        ed_crc_fallback_events <= ed_crc_fallback_events + 1;
      end
    end
  end

endmodule

bind mz_dct mz_dct_checker #(
    .APP_DEPTH(APP_DEPTH),
    .APP_AW   (APP_AW),
    .Q_BANKS  (Q_BANKS),
    .SH_W     (SH_W)
) u_dct_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mz_eng_cmd_valid_i(mz_eng_cmd_valid_i),
    .mz_dct_cmd_ready_o(mz_dct_cmd_ready_o),
    .command({
      mz_eng_cmd_bg_i,
      mz_eng_cmd_zc_i,
      mz_eng_cmd_kp_i,
      mz_eng_cmd_crc_sel_i,
      mz_eng_cmd_max_iter_i,
      mz_eng_cmd_term_en_i,
      mz_eng_cmd_ed_en_i,
      mz_eng_cmd_ed_limit_i,
      mz_eng_cmd_t0_i,
      mz_eng_cmd_td_i,
      mz_eng_cmd_offset_i,
      mz_eng_cmd_cover_cols_i
    }),
    .mz_dct_res_valid_o(mz_dct_res_valid_o),
    .mz_eng_res_ready_i(mz_eng_res_ready_i),
    .result({
      mz_dct_res_pass_o,
      mz_dct_res_crc_ok_o,
      mz_dct_res_syn_zero_o,
      mz_dct_res_fallback_o,
      mz_dct_res_aborted_o,
      mz_dct_res_iter_o,
      mz_dct_res_ed_iter_o,
      mz_dct_res_crc_o,
      mz_dct_res_app_writes_o,
      mz_dct_res_decided_sum_o
    }),
    .mz_ddp_hb_valid_i(mz_ddp_hb_valid_i),
    .mz_eng_hb_ready_i(mz_eng_hb_ready_i),
    .mz_ddp_hb_data_i(mz_ddp_hb_data_i),
    .mz_ddp_hb_nbits_i(mz_ddp_hb_nbits_i),
    .mz_ddp_hb_last_i(mz_ddp_hb_last_i),
    .pend_q(pend_words),
    .decode_issue(decode_issue),
    .issue(issue),
    .head_valid(head_valid),
    .head_addr(head_addr),
    .write_issue(write_issue),
    .write_addr(write_addr),
    .mz_dct_wr_en_o(mz_dct_wr_en_o),
    .mz_dct_ld_en_o(mz_dct_ld_en_o),
    .open_q(open_q),
    .iter_begin(iter_begin),
    .iter_started_q(mz_dct_res_iter_o),
    .cmd_max_iter_q(cmd_max_iter_q),
    .state_q(state_q),
    .fallback(mz_dct_res_fallback_o),
    .end_limit(end_limit),
    .end_crc(end_crc),
    .decide_count(mz_ddp_decide_count_i),
    .reenable_count(mz_ddp_reenable_count_i)
);
