`timescale 1ns / 1ps

module mz_dec_engine_checker #(
    parameter integer LANES  = 384,
    parameter integer HARQ_W = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      mz_eng_cmd_valid_i,
    input wire                      mz_eng_cmd_ready_o,
    input wire                      mz_eng_cmd_bg_i,
    input wire [               8:0] mz_eng_cmd_zc_i,
    input wire [              15:0] mz_eng_cmd_kp_i,
    input wire [               1:0] mz_eng_cmd_crc_sel_i,
    input wire [               7:0] mz_eng_cmd_max_iter_i,
    input wire                      mz_eng_cmd_term_en_i,
    input wire                      mz_eng_cmd_ed_en_i,
    input wire [               7:0] mz_eng_cmd_ed_limit_i,
    input wire [               9:0] mz_eng_cmd_t0_i,
    input wire [               7:0] mz_eng_cmd_td_i,
    input wire [               2:0] mz_eng_cmd_offset_i,
    input wire [               6:0] mz_eng_cmd_cover_cols_i,
    input wire                      mz_eng_abort_i,
    input wire                      mz_eng_ib_rd_en_o,
    input wire [               8:0] mz_eng_ib_rd_addr_o,
    input wire [LANES*HARQ_W-1:0] mz_eng_ib_rd_data_i,
    input wire                      mz_eng_hb_valid_o,
    input wire                      mz_eng_hb_ready_i,
    input wire [             127:0] mz_eng_hb_data_o,
    input wire [               7:0] mz_eng_hb_nbits_o,
    input wire                      mz_eng_hb_last_o,
    input wire                      mz_eng_res_valid_o,
    input wire                      mz_eng_res_ready_i,
    input wire                      mz_eng_res_pass_o,
    input wire                      mz_eng_res_crc_ok_o,
    input wire                      mz_eng_res_syn_zero_o,
    input wire                      mz_eng_res_fallback_o,
    input wire                      mz_eng_res_aborted_o,
    input wire [               7:0] mz_eng_res_iter_o,
    input wire [               7:0] mz_eng_res_ed_iter_o,
    input wire [              23:0] mz_eng_res_crc_o,
    input wire [              31:0] mz_eng_res_app_writes_o,
    input wire [              31:0] mz_eng_res_decided_sum_o,
    input wire                      mz_eng_iter_start_o,
    input wire                      mz_eng_iter_done_o,
    input wire                      mz_eng_busy_o
);

  localparam integer HB_W = 128;

  integer fail_count = 0;

  // DECODE WINDOW
  reg        in_decode;
  reg [15:0] kp;
  reg [ 7:0] max_iter;
  reg [ 8:0] zc;
  reg        ed_en;
  reg [ 7:0] ed_limit;
  integer    beats;
  integer    starts;
  integer    dones;

  wire       cmd_fire = mz_eng_cmd_valid_i && mz_eng_cmd_ready_o;
  wire       hb_fire = mz_eng_hb_valid_o && mz_eng_hb_ready_i;
  wire       res_fire = mz_eng_res_valid_o && mz_eng_res_ready_i;

  wire [15:0] beats_due = (kp + HB_W - 1) / HB_W;
  wire        last_due = (beats == beats_due - 1);
  wire [ 7:0] nbits_due = last_due ? (kp - HB_W * (beats_due - 1)) : HB_W;
  wire [ 2:0] passes = (zc > 2 * LANES) ? 3'd4 : (zc > LANES) ? 3'd2 : 3'd1;
  wire [HB_W-1:0] pad_mask = {HB_W{1'b1}} << mz_eng_hb_nbits_o;

  wire [108:0] result_payload = {
    mz_eng_res_pass_o,
    mz_eng_res_crc_ok_o,
    mz_eng_res_syn_zero_o,
    mz_eng_res_fallback_o,
    mz_eng_res_aborted_o,
    mz_eng_res_iter_o,
    mz_eng_res_ed_iter_o,
    mz_eng_res_crc_o,
    mz_eng_res_app_writes_o,
    mz_eng_res_decided_sum_o
  };
  wire [136:0] beat_payload = {mz_eng_hb_data_o, mz_eng_hb_nbits_o, mz_eng_hb_last_o};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_decode <= 1'b0;
      kp <= 16'd0;
      max_iter <= 8'd0;
      zc <= 9'd0;
      ed_en <= 1'b0;
      ed_limit <= 8'd0;
      beats <= 0;
      starts <= 0;
      dones <= 0;
    end else begin
      if (cmd_fire) begin
        in_decode <= 1'b1;
        kp <= mz_eng_cmd_kp_i;
        max_iter <= mz_eng_cmd_max_iter_i;
        zc <= mz_eng_cmd_zc_i;
        ed_en <= mz_eng_cmd_ed_en_i;
        ed_limit <= mz_eng_cmd_ed_limit_i;
        beats <= 0;
        starts <= 0;
        dones <= 0;
      end
      if (hb_fire) beats <= beats + 1;
      if (mz_eng_iter_start_o) starts <= starts + 1;
      if (mz_eng_iter_done_o) dones <= dones + 1;
      if (res_fire) in_decode <= 1'b0;
    end
  end

  task automatic fail(input string what);
    fail_count = fail_count + 1;
    $error("engine checker: %s", what);
  endtask

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(mz_eng_cmd_ready_o || mz_eng_hb_valid_o || mz_eng_res_valid_o
      || mz_eng_ib_rd_en_o || mz_eng_busy_o || mz_eng_iter_start_o || mz_eng_iter_done_o))
  else
    fail($sformatf("output high in reset: ready %b hb_valid %b res_valid %b rd_en %b busy %b iter_start %b iter_done %b",
                   mz_eng_cmd_ready_o, mz_eng_hb_valid_o, mz_eng_res_valid_o, mz_eng_ib_rd_en_o, mz_eng_busy_o,
                   mz_eng_iter_start_o, mz_eng_iter_done_o));

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(!rst_n) |-> mz_eng_cmd_ready_o)
  else fail("command not ready in the first cycle after reset");

  // KNOWN VALUES
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mz_eng_cmd_ready_o, mz_eng_hb_valid_o, mz_eng_res_valid_o, mz_eng_ib_rd_en_o, mz_eng_busy_o,
       mz_eng_iter_start_o, mz_eng_iter_done_o}))
  else fail("control output unknown");

  a_read_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_ib_rd_en_o |-> !$isunknown(mz_eng_ib_rd_addr_o))
  else fail("read address unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_hb_valid_o |-> !$isunknown(beat_payload))
  else fail("hard-bit beat unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_res_valid_o |-> !$isunknown(result_payload))
  else fail("result unknown");

  // COMMAND AND BUSY
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_cmd_ready_o |-> !in_decode)
  else fail("command ready during a decode");

  a_ready_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) res_fire |=> mz_eng_cmd_ready_o)
  else fail("command not ready in the cycle after the result");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_busy_o == in_decode)
  else fail("busy differs from the span between command and result");

  // INPUT BUFFER
  a_read_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_ib_rd_en_o |-> in_decode)
  else fail("input-buffer read outside a decode");

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_ib_rd_en_o |-> mz_eng_ib_rd_addr_o < 68 * passes)
  else fail("input-buffer read beyond 68 P words");

  // HARD-BIT STREAM
  a_beat_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_hb_valid_o |-> in_decode && beats < beats_due)
  else fail("hard-bit beat outside a decode or beyond ceil(K'/128)");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_hb_valid_o && !mz_eng_hb_ready_i |=> mz_eng_hb_valid_o && $stable(beat_payload))
  else fail("hard-bit beat dropped or changed while stalled");

  a_beat_nbits :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_hb_valid_o |-> mz_eng_hb_nbits_o == nbits_due)
  else fail("hard-bit beat count of valid bits");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_hb_valid_o |-> mz_eng_hb_last_o == last_due)
  else fail("hard-bit last flag");

  a_beat_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_hb_valid_o && mz_eng_hb_nbits_o < HB_W |-> (mz_eng_hb_data_o & pad_mask) == 0)
  else fail("hard bits at or above K' are not zero");

  // RESULT
  a_result_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_res_valid_o |-> in_decode)
  else fail("result outside a decode");

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && !mz_eng_res_ready_i |=> mz_eng_res_valid_o && $stable(result_payload))
  else fail("result dropped or changed while stalled");

  a_result_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o |-> (mz_eng_res_aborted_o ? beats == 0 : beats == beats_due))
  else fail("result before the last hard-bit beat, or beats with an abort");

  a_result_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o |-> mz_eng_res_iter_o <= max_iter && (mz_eng_res_aborted_o || mz_eng_res_iter_o >= 1))
  else fail("iteration count above the cap or zero");

  a_result_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && !mz_eng_res_aborted_o |-> starts == mz_eng_res_iter_o && dones == starts)
  else fail("iteration pulses differ from the iteration count");

  a_pass_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && mz_eng_res_pass_o |-> mz_eng_res_syn_zero_o && mz_eng_res_crc_ok_o)
  else fail("pass without zero syndrome and matching CRC");

  a_result_ed_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && !ed_en |-> !mz_eng_res_fallback_o && mz_eng_res_ed_iter_o == 8'd0 &&
      mz_eng_res_decided_sum_o == 32'd0)
  else fail("early-decision counts with early decision off");

  a_result_ed_iter :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && ed_en && !mz_eng_res_aborted_o |->
      mz_eng_res_ed_iter_o >= 8'd1 && mz_eng_res_ed_iter_o <= ed_limit && mz_eng_res_ed_iter_o <= mz_eng_res_iter_o)
  else fail("early-decision iterations outside 1 to ED_LIMIT or above the iteration count");

  a_result_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_eng_res_valid_o && mz_eng_res_fallback_o && !mz_eng_res_aborted_o |->
      mz_eng_res_ed_iter_o < mz_eng_res_iter_o)
  else fail("fallback without an iteration of its own");

  // ITERATION PULSES
  a_pulse_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_iter_start_o || mz_eng_iter_done_o |-> in_decode)
  else fail("iteration pulse outside a decode");

  a_pulse_cap :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_iter_start_o |-> starts < max_iter)
  else fail("more iterations started than the cap");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) mz_eng_iter_done_o |-> dones < starts + mz_eng_iter_start_o)
  else fail("iteration done without its start");

endmodule
