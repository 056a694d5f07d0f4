// Assertions on the decoder datapath, bound into every mz_ddp.
module mz_ddp_checker #(
    parameter integer Q_AW   = 6,
    parameter integer LANES  = 384,
    parameter integer APP_W  = 10,
    parameter integer GROUP_LANES = 32,
    parameter integer LANE_W = APP_W + 1,  // derived, never overridden
    parameter integer SH_W = $clog2(LANES + 1),  // derived, never overridden
    parameter integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // memories
    input wire                cm_read,
    input wire                cm_write,
    input wire                cm_pend_q,
    input wire                s4_decode,
    input wire                s4_last_q,
    input wire                mz_dct_q_rd_en_i,
    input wire                mz_dct_q_bypass_i,
    input wire                q_read,
    input wire [    Q_AW-1:0] q_read_addr,
    input wire [    Q_AW-1:0] q_write_addr,
    input wire                mz_dct_wr_en_i,
    input wire                mz_dct_ld_en_i,
    input wire [  GROUPS-1:0] write_en_q,
    input wire [2*GROUPS-1:0] cm_wbank_q,

    // hard bits
    input wire         mz_ddp_hb_valid_o,
    input wire [127:0] mz_ddp_hb_data_o,
    input wire [  7:0] mz_ddp_hb_nbits_o,
    input wire         credit_zero,
    input wire         column_issue,

    // early decision
    input wire [          LANES-1:0] window_q,
    input wire                       s3_valid_q,
    input wire [   LANES*LANE_W-1:0] app_s3,
    input wire [   LANES*LANE_W-1:0] app_wdata,
    input wire [          LANES-1:0] app_lane_we,
    input wire [          LANES-1:0] kept_p2,
    input wire [           SH_W-1:0] mz_ddp_kept_count_o,
    input wire [          LANES-1:0] decide_p2,
    input wire [          LANES-1:0] changed,
    input wire [      GROUPS-1:0] ed_decide_en_q,
    input wire [      GROUPS-1:0] ed_release_q,
    input wire [GROUPS*APP_W-1:0] ed_thr_q,
    input wire [GROUPS*APP_W-1:0] ed_t0_q
);

  localparam [APP_W-1:0] APP_MAX = (1 << (APP_W - 1)) - 1;
  localparam [APP_W-1:0] APP_MIN = -APP_MAX;

  // The lanes are tested in a loop, and only on the cycles that the assertions sample, because a
  // continuous assignment for each lane is evaluated on every change of the lane-wide words.
  function automatic logic [LANES-1:0] read_forced(input logic [LANES*LANE_W-1:0] word);
    logic [APP_W-1:0] value;
    for (int lane = 0; lane < LANES; lane++) begin
      value = word[lane*LANE_W+:APP_W];
      read_forced[lane] = !word[lane*LANE_W+APP_W] || value == APP_MAX || value == APP_MIN;
    end
  endfunction

  function automatic logic [LANES-1:0] group_lanes(input logic [GROUPS-1:0] copies);
    for (int lane = 0; lane < LANES; lane++) begin
      group_lanes[lane] = copies[lane/GROUP_LANES];
    end
  endfunction

  function automatic logic [LANES-1:0] write_forced(input logic [LANES*LANE_W-1:0] word,
                                                    input logic [LANES-1:0] changed_lanes);
    logic [APP_W-1:0] value;
    for (int lane = 0; lane < LANES; lane++) begin
      value = word[lane*LANE_W+:APP_W];
      write_forced[lane] = word[lane*LANE_W+APP_W] && !changed_lanes[lane] &&
          (value == APP_MAX || value == APP_MIN);
    end
  endfunction

  // ONE READ AND ONE WRITE A CYCLE
  a_cm_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_read && cm_write))
  else mz_check_pkg::fail("ddp: check memory read and written in one cycle");

  a_cm_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s4_decode && s4_last_q && cm_pend_q |-> cm_write)
  else mz_check_pkg::fail("ddp: check memory write dropped by the next sub-layer");

  a_app_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mz_dct_wr_en_i && mz_dct_ld_en_i))
  else mz_check_pkg::fail("ddp: two APP writes in one cycle");

  // The Q store returns the old word on a read of the address written in the same cycle. The bypass
  // flag comes from the sub-layer order, so these two check it against the addresses.
  a_q_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) q_read && s4_decode |-> q_read_addr != q_write_addr)
  else mz_check_pkg::fail($sformatf("ddp: Q store read of slot %0d while it is written", q_read_addr));

  a_q_bypass_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_q_bypass_i |-> mz_dct_q_rd_en_i && s4_decode && q_read_addr == q_write_addr)
  else mz_check_pkg::fail($sformatf("ddp: Q bypass of slot %0d without its phase 1 write", q_read_addr));

  // EARLY DECISION
  // A decided lane reads as +-A, and a write that does not re-enable it leaves it decided with the same
  // value, whether the lane is rewritten in a new rotation or not written at all.
  a_decided_reads_forced :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> (~read_forced(app_s3) & window_q) == {LANES{1'b0}})
  else mz_check_pkg::fail("ddp: decided lane read with a value other than +-A");

  a_decided_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_wr_en_i |-> (kept_p2 & app_lane_we & ~write_forced(app_wdata, changed)) == {LANES{1'b0}})
  else mz_check_pkg::fail("ddp: decided lane written with a new value without a re-enable");

  a_decide_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_wr_en_i |-> (decide_p2 & window_q & ~group_lanes(ed_decide_en_q)) == {LANES{1'b0}})
  else mz_check_pkg::fail("ddp: bit decided outside the early-decision pass");

  a_release_keeps_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_dct_wr_en_i |-> (kept_p2 & window_q & group_lanes(ed_release_q)) == {LANES{1'b0}})
  else mz_check_pkg::fail("ddp: decided lane kept by a write with early decision off");

  // The APP_WRITES sum takes the lanes that a write leaves unwritten from the kept count, so the count
  // must match the lane enables that the APP memory received two cycles before.
  a_kept_count_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(mz_dct_wr_en_i, 2) |-> mz_ddp_kept_count_o == $past($countones(window_q & ~app_lane_we), 2))
  else mz_check_pkg::fail("ddp: lane count of a write differs from the APP lane enables");

  // LANE GROUP COPIES
  // Every group of lanes reads its own copy of a lane control, and all copies must agree.
  a_write_en_copies :
  assert property (@(posedge clk) disable iff (!rst_n) write_en_q == {GROUPS{mz_dct_wr_en_i}})
  else mz_check_pkg::fail("ddp: a copy of the APP write enable differs from the sequencer's");

  a_cm_wbank_copies :
  assert property (@(posedge clk) disable iff (!rst_n) cm_wbank_q == {GROUPS{cm_wbank_q[1:0]}})
  else mz_check_pkg::fail("ddp: copies of the check memory write bank differ");

  a_ed_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ed_decide_en_q == {GROUPS{ed_decide_en_q[0]}} && ed_release_q == {GROUPS{ed_release_q[0]}} &&
      ed_thr_q == {GROUPS{ed_thr_q[APP_W-1:0]}} && ed_t0_q == {GROUPS{ed_t0_q[APP_W-1:0]}})
  else mz_check_pkg::fail("ddp: copies of the early-decision settings differ");

  // HARD BITS
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) column_issue |-> !credit_zero)
  else mz_check_pkg::fail("ddp: readout column issued without room in the column queue");

  a_beat_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_ddp_hb_valid_o && mz_ddp_hb_nbits_o < 8'd128 |->
      (mz_ddp_hb_data_o & ({128{1'b1}} << mz_ddp_hb_nbits_o)) == 128'd0)
  else mz_check_pkg::fail("ddp: hard-bit beat has bits set at or above its count");

endmodule

bind mz_ddp mz_ddp_checker #(
    .Q_AW       (Q_AW),
    .LANES      (LANES),
    .APP_W      (APP_W),
    .GROUP_LANES(GROUP_LANES)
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
    .write_en_q       (write_en_q),
    .cm_wbank_q       (cm_wbank_q),
    .mz_ddp_hb_valid_o(mz_ddp_hb_valid_o),
    .mz_ddp_hb_data_o (mz_ddp_hb_data_o),
    .mz_ddp_hb_nbits_o(mz_ddp_hb_nbits_o),
    .credit_zero      (!mz_ddp_ro_credit_o),
    .column_issue     (mz_dct_rd_en_i && mz_dct_rd_first_i && (mz_dct_rd_mode_i == MODE_READOUT)),
    .window_q         (window_q),
    .s3_valid_q       (s3_valid_q),
    .app_s3           (app_s3),
    .app_wdata        (app_wdata),
    .app_lane_we      (app_lane_we),
    .kept_p2          (kept_p2),
    .mz_ddp_kept_count_o(mz_ddp_kept_count_o),
    .decide_p2        (decide_p2),
    .changed          (changed),
    .ed_decide_en_q   (ed_decide_en_q),
    .ed_release_q     (ed_release_q),
    .ed_thr_q         (ed_thr_q),
    .ed_t0_q          (ed_t0_q)
);
