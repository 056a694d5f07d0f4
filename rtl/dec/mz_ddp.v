// Decoder datapath: APP, check-message and Q memories, cyclic shifter, check processors and hard-bit packer.
module mz_ddp #(
    parameter integer LANES = 384,
    parameter integer HARQ_W = 8,
    parameter integer LLR_W = 8,
    parameter integer MAXP = 384 / LANES,  // derived, never overridden
    parameter integer APP_AW = $clog2(68 * MAXP),  // derived, never overridden
    parameter integer CM_AW = $clog2(46 * MAXP),  // derived, never overridden
    parameter integer SH_W = $clog2(LANES + 1)  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // configuration, stable during a decode
    input wire [SH_W-1:0] mz_dct_cfg_zp_i,
    input wire [     1:0] mz_dct_cfg_log2p_i,
    input wire [     2:0] mz_dct_cfg_offset_i,
    input wire [     8:0] mz_dct_cfg_zc_i,
    input wire [    15:0] mz_dct_cfg_kp_i,
    input wire [    15:0] mz_dct_cfg_ncb_i,
    input wire [     6:0] mz_dct_cfg_cols_i,
    input wire            mz_dct_cm_clear_i,

    // phase 1 read issue
    input wire              mz_dct_rd_en_i,
    input wire [       1:0] mz_dct_rd_mode_i,
    input wire [APP_AW-1:0] mz_dct_rd_addr_i,
    input wire [  SH_W-1:0] mz_dct_rd_right_i,
    input wire [  SH_W-1:0] mz_dct_rd_left_i,
    input wire [       4:0] mz_dct_rd_slot_i,
    input wire [       1:0] mz_dct_rd_bank_i,
    input wire              mz_dct_rd_first_i,
    input wire              mz_dct_rd_last_i,
    input wire [ CM_AW-1:0] mz_dct_rd_cm_addr_i,
    input wire [       1:0] mz_dct_rd_word_i,
    input wire              mz_dct_rd_skip_i,

    // phase 2
    input wire              mz_dct_q_rd_en_i,
    input wire [       1:0] mz_dct_q_rd_bank_i,
    input wire [       4:0] mz_dct_q_rd_slot_i,
    input wire              mz_dct_q_bypass_i,
    input wire              mz_dct_wr_en_i,
    input wire              mz_dct_wr_same_i,
    input wire [APP_AW-1:0] mz_dct_app_waddr_i,  // write or load address

    // early decision
    input  wire            mz_dct_ed_on_i,
    input  wire [    10:0] mz_dct_ed_thr_i,
    input  wire [     9:0] mz_dct_ed_t0_i,
    output wire [SH_W-1:0] mz_ddp_kept_count_o,     // lanes left unwritten, two cycles after the write
    output wire [SH_W-1:0] mz_ddp_decide_count_o,
    output wire [SH_W-1:0] mz_ddp_reenable_count_o,

    // APP load
    input wire                    mz_dct_ld_capture_i,
    input wire                    mz_dct_ld_en_i,
    input wire                    mz_dct_ld_zero_i,
    input wire [LANES*HARQ_W-1:0] mz_eng_ib_rd_data_i,

    // readout
    input  wire mz_dct_ro_start_i,
    input  wire mz_dct_ro_check_i,  // beats go to the CRC only
    output wire mz_ddp_ro_credit_o,

    // status
    output wire mz_ddp_unsat_o,
    output wire mz_ddp_changed_o,

    // hard bits
    output wire         mz_ddp_hb_valid_o,
    input  wire         mz_eng_hb_ready_i,
    output wire         mz_ddp_hb_take_o,
    output wire [127:0] mz_ddp_hb_data_o,
    output wire [  7:0] mz_ddp_hb_nbits_o,
    output wire         mz_ddp_hb_last_o,

    // soft output
    output wire         mz_ddp_so_credit_o,
    output wire         mz_ddp_so_done_o,
    output wire         mz_ddp_so_valid_o,
    input  wire         mz_eng_so_ready_i,
    output wire [511:0] mz_ddp_so_data_o,
    output wire [ 15:0] mz_ddp_so_k_o,
    output wire [  6:0] mz_ddp_so_count_o,
    output wire         mz_ddp_so_last_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_SWEEP = 2'd1;
  localparam [1:0] MODE_READOUT = 2'd2;
  localparam [1:0] MODE_SOFT = 2'd3;

  localparam integer APP_W = HARQ_W + 2;
  localparam integer LANE_W = APP_W + 1;  // {decided, APP}
  localparam integer MAG_W = HARQ_W - 1;  // check message magnitude
  localparam integer SLOT_W = 5;
  localparam integer MAX_DEG = 19;
  localparam integer MSG_W = 2 * MAG_W + SLOT_W + MAX_DEG;
  localparam integer QE_W = APP_W + 2;
  localparam integer Q_BANKS = MZ_DEC_Q_BANKS;
  localparam integer Q_DEPTH = 64;
  localparam integer Q_AW = 6;
  localparam [Q_AW-1:0] BANK1_BASE = MAX_DEG[Q_AW-1:0];
  localparam [Q_AW-1:0] BANK2_BASE = 6'd2 * MAX_DEG[Q_AW-1:0];
  localparam integer APP_DEPTH = MZ_MAX_COLS * MAXP;
  localparam integer CM_DEPTH = MZ_MAX_ROWS * MAXP;
  localparam [10:0] APP_MAX = (11'd1 << (HARQ_W + 1)) - 11'd1;
  localparam [10:0] T0_MAX = APP_MAX + (11'd1 << (HARQ_W - 1)) - 11'd1;
  localparam integer GROUP_LANES = 32;  // lanes that read one copy of a lane control
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  function [Q_AW-1:0] q_addr;
    input [1:0] bank;
    input [SLOT_W-1:0] slot;
    begin
      case (bank)
        2'd1: q_addr = BANK1_BASE + {1'b0, slot};
        2'd2: q_addr = BANK2_BASE + {1'b0, slot};
        default: q_addr = {1'b0, slot};
      endcase
    end
  endfunction

  // The Q store holds three banks of 19 edge slots in 64 entries.
  generate
    if (Q_BANKS != 3) begin : g_q_banks_not_three
      mz_dec_q_banks_not_three u_error ();
    end
  endgenerate

  genvar lane;
  genvar group;

  // LANE WINDOW
  reg [LANES-1:0] window_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_window
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q[lane] <= 1'b0;
        end else begin
          window_q[lane] <= (lane < mz_dct_cfg_zp_i);
        end
      end
    end
  endgenerate

  // READ PIPELINE CONTROL
  reg              s1_valid_q;
  reg              s2_valid_q;
  reg              s3_valid_q;
  reg              s4_valid_q;
  reg [       1:0] s1_mode_q;
  reg [       1:0] s2_mode_q;
  reg [       1:0] s3_mode_q;
  reg [       1:0] s4_mode_q;
  reg              s1_first_q;
  reg              s2_first_q;
  reg              s3_first_q;
  reg              s4_first_q;
  reg              s1_last_q;
  reg              s2_last_q;
  reg              s3_last_q;
  reg              s4_last_q;
  reg [SLOT_W-1:0] s1_slot_q;
  reg [SLOT_W-1:0] s2_slot_q;
  reg [SLOT_W-1:0] s3_slot_q;
  reg [SLOT_W-1:0] s4_slot_q;
  reg [       1:0] s1_bank_q;
  reg [       1:0] s2_bank_q;
  reg [       1:0] s3_bank_q;
  reg [       1:0] s4_bank_q;
  reg [ CM_AW-1:0] s1_cm_q;
  reg [ CM_AW-1:0] s2_cm_q;
  reg [ CM_AW-1:0] s3_cm_q;
  reg [ CM_AW-1:0] s4_cm_q;
  reg [       1:0] s1_word_q;
  reg [       1:0] s2_word_q;
  reg [       1:0] s3_word_q;
  reg [  SH_W-1:0] s1_right_q;
  reg [  SH_W-1:0] s1_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= mz_dct_rd_en_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    s1_mode_q  <= mz_dct_rd_mode_i;
    s1_first_q <= mz_dct_rd_first_i;
    s1_last_q  <= mz_dct_rd_last_i;
    s1_slot_q  <= mz_dct_rd_slot_i;
    s1_bank_q  <= mz_dct_rd_bank_i;
    s1_cm_q    <= mz_dct_rd_cm_addr_i;
    s1_word_q  <= mz_dct_rd_word_i;
    s1_right_q <= mz_dct_rd_right_i;
    s1_left_q  <= mz_dct_rd_left_i;
    s2_mode_q  <= s1_mode_q;
    s2_first_q <= s1_first_q;
    s2_last_q  <= s1_last_q;
    s2_slot_q  <= s1_slot_q;
    s2_bank_q  <= s1_bank_q;
    s2_cm_q    <= s1_cm_q;
    s2_word_q  <= s1_word_q;
    s3_mode_q  <= s2_mode_q;
    s3_first_q <= s2_first_q;
    s3_last_q  <= s2_last_q;
    s3_slot_q  <= s2_slot_q;
    s3_bank_q  <= s2_bank_q;
    s3_cm_q    <= s2_cm_q;
    s3_word_q  <= s2_word_q;
    s4_mode_q  <= s3_mode_q;
    s4_first_q <= s3_first_q;
    s4_last_q  <= s3_last_q;
    s4_slot_q  <= s3_slot_q;
    s4_bank_q  <= s3_bank_q;
    s4_cm_q    <= s3_cm_q;
  end

  wire s2_decode = s2_valid_q && (s2_mode_q == MODE_DECODE);
  wire s4_decode = s4_valid_q && (s4_mode_q == MODE_DECODE);
  wire s4_update = s4_valid_q && (s4_mode_q == MODE_DECODE || s4_mode_q == MODE_SWEEP);
  wire s3_readout = s3_valid_q && (s3_mode_q == MODE_READOUT);
  wire s2_soft = s2_valid_q && (s2_mode_q == MODE_SOFT);
  wire s3_soft = s3_valid_q && (s3_mode_q == MODE_SOFT);

  // Soft readout words of columns that were never loaded pass the pipeline without a read.
  reg  s1_skip_q;
  reg  s2_skip_q;
  reg  s3_skip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_skip_q <= 1'b0;
      s2_skip_q <= 1'b0;
      s3_skip_q <= 1'b0;
    end else begin
      s1_skip_q <= mz_dct_rd_skip_i;
      s2_skip_q <= s1_skip_q;
      s3_skip_q <= s2_skip_q;
    end
  end

  // APP LOAD DATA
  // The soft readout takes its input-buffer words through the same register, aligned with s3.
  reg [LANES*HARQ_W-1:0] ib_q;

  always @(posedge clk) begin
    if (mz_dct_ld_capture_i || s2_soft) begin
      ib_q <= mz_eng_ib_rd_data_i;
    end
  end

  // APP MEMORY
  // Each lane holds its decided flag beside the APP value. A word is stored in the rotation of its
  // last writer, so a decided lane is rewritten with its forced value whenever its word moves to
  // another rotation, and its enable is dropped only when the rotation stays.
  wire [LANES*LANE_W-1:0] app_rdata;
  wire [LANES*LANE_W-1:0] app_p2;
  wire [LANES*LANE_W-1:0] app_load;
  wire [LANES*LANE_W-1:0] app_wdata;
  wire [       LANES-1:0] kept_p2;
  wire [       LANES-1:0] decide_p2;
  wire [       LANES-1:0] reenable_p2;
  wire [       LANES-1:0] app_lane_we;
  wire [       LANES-1:0] write_lanes;

  // Each group of lanes reads its own copy of the write enable, so that no flop drives the write
  // selects of every lane. The copies are under dont_touch because synthesis otherwise joins them.
  (* dont_touch = "true" *) reg [GROUPS-1:0] write_en_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_load
      assign app_load[lane*LANE_W+:LANE_W] = mz_dct_ld_zero_i ? {LANE_W{1'b0}} :
          {1'b0, {2{ib_q[lane*HARQ_W+HARQ_W-1]}}, ib_q[lane*HARQ_W+:HARQ_W]};
      assign write_lanes[lane] = write_en_q[lane/GROUP_LANES];
      assign app_wdata[lane*LANE_W+:LANE_W] = write_lanes[lane] ? app_p2[lane*LANE_W+:LANE_W] :
          app_load[lane*LANE_W+:LANE_W];
    end
  endgenerate

  assign app_lane_we = window_q & ({LANES{mz_dct_ld_en_i}} |
      (write_lanes & ~(kept_p2 & {LANES{mz_dct_wr_same_i}})));

  mz_ram_1r1w #(
      .DEPTH(APP_DEPTH),
      .WIDTH(LANES * LANE_W),
      .LANES(LANES)
  ) u_app (
      .clk  (clk),
      .re   (mz_dct_rd_en_i),
      .raddr(mz_dct_rd_addr_i),
      .rdata(app_rdata),
      .we   (app_lane_we),
      .waddr(mz_dct_app_waddr_i),
      .wdata(app_wdata)
  );

  // SHIFTER
  wire [LANES*LANE_W-1:0] app_s3;

  mz_dec_shifter #(
      .LANES(LANES),
      .WIDTH(LANE_W)
  ) u_shifter (
      .clk                      (clk),
      .mz_dec_shifter_data_s1_i (app_rdata),
      .mz_dec_shifter_window_i  (window_q),
      .mz_dec_shifter_right_s1_i(s1_right_q),
      .mz_dec_shifter_left_s1_i (s1_left_q),
      .mz_dec_shifter_data_s3_o (app_s3)
  );

  // CHECK MESSAGE MEMORY
  // Valid bits clear the memory logically at decode start. The write of a finished sub-layer waits a
  // cycle when the next sub-layer reads its own word in the same cycle.
  reg  [   CM_DEPTH-1:0] cm_valid_q;
  reg                    cm_valid_s2_q;
  reg                    cm_pend_q;
  reg  [      CM_AW-1:0] cm_waddr_q;
  (* dont_touch = "true" *) reg [2*GROUPS-1:0] cm_wbank_q;  // a copy for each group of lanes
  reg                    cm_read_q;
  reg                    cm_write_q;
  reg                    cm_en_q;
  reg  [      CM_AW-1:0] cm_addr_q;
  wire [LANES*MSG_W-1:0] cm_rdata;
  wire [LANES*MSG_W-1:0] cm_wdata;

  // The valid bits are read through a copy padded to every address, so that no read passes the end.
  localparam integer CM_SPAN = 1 << CM_AW;

  wire [CM_SPAN-1:0] cm_valid_all = {{(CM_SPAN - CM_DEPTH) {1'b0}}, cm_valid_q};

  // The memory controls come straight from flops, because at 384 lanes they drive about 60 macros.
  wire                   cm_read = cm_read_q;
  // The same as cm_write_q, built apart from it so that the macro-facing flop drives only the macros.
  wire                   cm_write = cm_pend_q && !cm_read_q;
  wire                   cm_finish = s4_decode && s4_last_q;
  wire                   cm_read_next = mz_dct_rd_en_i && mz_dct_rd_first_i && (mz_dct_rd_mode_i == MODE_DECODE);
  wire                   cm_pend_next = cm_finish || (cm_pend_q && !cm_write);
  wire                   cm_write_next = cm_pend_next && !cm_read_next;
  wire [      CM_AW-1:0] cm_waddr_next = cm_finish ? s4_cm_q : cm_waddr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_valid_q    <= {CM_DEPTH{1'b0}};
      cm_valid_s2_q <= 1'b0;
      cm_pend_q     <= 1'b0;
      cm_waddr_q    <= {CM_AW{1'b0}};
      cm_read_q     <= 1'b0;
      cm_write_q    <= 1'b0;
      cm_en_q       <= 1'b0;
      cm_addr_q     <= {CM_AW{1'b0}};
    end else begin
      if (mz_dct_cm_clear_i) begin
        cm_valid_q <= {CM_DEPTH{1'b0}};
      end else if (cm_write) begin
        cm_valid_q[cm_waddr_q] <= 1'b1;
      end
      cm_valid_s2_q <= cm_valid_all[s1_cm_q];
      cm_pend_q     <= cm_pend_next;
      cm_waddr_q    <= cm_waddr_next;
      cm_read_q  <= cm_read_next;
      cm_write_q <= cm_write_next;
      cm_en_q    <= cm_read_next || cm_write_next;
      cm_addr_q  <= cm_read_next ? mz_dct_rd_cm_addr_i : cm_waddr_next;
    end
  end

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_cm_wbank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cm_wbank_q[group*2+:2] <= 2'd0;
        end else if (cm_finish) begin
          cm_wbank_q[group*2+:2] <= s4_bank_q;
        end
      end
    end
  endgenerate

  mz_ram_sp #(
      .DEPTH(CM_DEPTH),
      .WIDTH(LANES * MSG_W),
      .LANES(LANES)
  ) u_cm (
      .clk  (clk),
      .en   (cm_en_q),
      .we   ({LANES{cm_write_q}}),
      .addr (cm_addr_q),
      .wdata(cm_wdata),
      .rdata(cm_rdata)
  );

  // Q STORE
  // A bypassed read takes the word that phase 1 writes in the same cycle from the check processors,
  // so the store itself never reads a slot while it is written.
  wire [LANES*QE_W-1:0] q_wdata;
  wire [LANES*QE_W-1:0] q_rdata;
  wire                  q_read = mz_dct_q_rd_en_i && !mz_dct_q_bypass_i;
  reg                   p1_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= mz_dct_q_rd_en_i;
    end
  end

  // The sequencer writes two cycles after its Q read, so the copies load from the Q read stage.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_write_en
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_en_q[group] <= 1'b0;
        end else begin
          write_en_q[group] <= p1_valid_q;
        end
      end
    end
  endgenerate

  mz_ram_1r1w #(
      .DEPTH(Q_DEPTH),
      .WIDTH(LANES * QE_W),
      .LANES(LANES)
  ) u_q (
      .clk  (clk),
      .re   (q_read),
      .raddr(q_addr(mz_dct_q_rd_bank_i, mz_dct_q_rd_slot_i)),
      .rdata(q_rdata),
      .we   ({LANES{s4_decode}}),
      .waddr(q_addr(s4_bank_q, s4_slot_q)),
      .wdata(q_wdata)
  );

  // EARLY DECISION SETTINGS
  // A threshold at or above the largest APP magnitude decides nothing. T0 is clamped where the
  // saturated re-enable value no longer depends on it.
  wire ed_decide_en = mz_dct_ed_on_i && (mz_dct_ed_thr_i < APP_MAX);
  wire [APP_W-1:0] ed_t0 = ({1'b0, mz_dct_ed_t0_i} < T0_MAX) ? mz_dct_ed_t0_i[APP_W-1:0] : T0_MAX[APP_W-1:0];

  // Each group of lanes compares against its own copy of the settings, so that no register drives the
  // threshold inputs of every lane. The copies are under dont_touch because synthesis otherwise joins
  // registers that are equal from reset on.
  (* dont_touch = "true" *) reg [GROUPS-1:0] ed_decide_en_q;
  (* dont_touch = "true" *) reg [GROUPS-1:0] ed_release_q;  // a write re-enables every decided lane
  (* dont_touch = "true" *) reg [GROUPS*APP_W-1:0] ed_thr_q;
  (* dont_touch = "true" *) reg [GROUPS*APP_W-1:0] ed_t0_q;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_ed_copy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ed_decide_en_q[group]        <= 1'b0;
          ed_release_q[group]          <= 1'b0;
          ed_thr_q[group*APP_W+:APP_W] <= {APP_W{1'b0}};
          ed_t0_q[group*APP_W+:APP_W]  <= {APP_W{1'b0}};
        end else begin
          ed_decide_en_q[group]        <= ed_decide_en;
          ed_release_q[group]          <= !mz_dct_ed_on_i;
          ed_thr_q[group*APP_W+:APP_W] <= mz_dct_ed_thr_i[APP_W-1:0];
          ed_t0_q[group*APP_W+:APP_W]  <= ed_t0;
        end
      end
    end
  endgenerate

  // CHECK PROCESSORS
  wire [LANES-1:0] parity;
  wire [LANES-1:0] changed;
  wire [LANES-1:0] hard_s3;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [MSG_W-1:0] old_msg = cm_valid_s2_q ? cm_rdata[lane*MSG_W+:MSG_W] : {MSG_W{1'b0}};

      assign hard_s3[lane] = app_s3[lane*LANE_W+APP_W-1];

      mz_dec_cnu #(
          .APP_W  (APP_W),
          .Q_BANKS(Q_BANKS),
          .MAX_DEG(MAX_DEG),
          .MAG_W  (MAG_W),
          .SLOT_W (SLOT_W)
      ) u_cnu (
          .clk                     (clk),
          .mz_dec_cnu_load_old_s2_i(s2_decode && s2_first_q),
          .mz_dec_cnu_old_msg_s2_i (old_msg),
          .mz_dec_cnu_slot_s2_i    (s2_slot_q),
          .mz_dec_cnu_app_s3_i     (app_s3[lane*LANE_W+:APP_W]),
          .mz_dec_cnu_decided_s3_i (app_s3[lane*LANE_W+APP_W]),
          .mz_dec_cnu_update_s4_i  (s4_update),
          .mz_dec_cnu_first_s4_i   (s4_first_q),
          .mz_dec_cnu_last_s4_i    (s4_last_q),
          .mz_dec_cnu_slot_s4_i    (s4_slot_q),
          .mz_dec_cnu_bank_s4_i    (s4_bank_q),
          .mz_dec_cnu_q_entry_s4_o (q_wdata[lane*QE_W+:QE_W]),
          .mz_dec_cnu_parity_s5_o  (parity[lane]),
          .mz_dec_cnu_offset_i     (mz_dct_cfg_offset_i),
          .mz_dec_cnu_cm_bank_i    (cm_wbank_q[(lane/GROUP_LANES)*2+:2]),
          .mz_dec_cnu_cm_msg_o     (cm_wdata[lane*MSG_W+:MSG_W]),
          .mz_dec_cnu_decide_en_i  (ed_decide_en_q[lane/GROUP_LANES]),
          .mz_dec_cnu_release_i    (ed_release_q[lane/GROUP_LANES]),
          .mz_dec_cnu_threshold_i  (ed_thr_q[(lane/GROUP_LANES)*APP_W+:APP_W]),
          .mz_dec_cnu_t0_i         (ed_t0_q[(lane/GROUP_LANES)*APP_W+:APP_W]),
          .mz_dec_cnu_bank_t_i     (mz_dct_q_rd_bank_i),
          .mz_dec_cnu_slot_t_i     (mz_dct_q_rd_slot_i),
          .mz_dec_cnu_bypass_t_i   (mz_dct_q_bypass_i),
          .mz_dec_cnu_update_p1_i  (p1_valid_q),
          .mz_dec_cnu_q_entry_p1_i (q_rdata[lane*QE_W+:QE_W]),
          .mz_dec_cnu_app_p2_o     (app_p2[lane*LANE_W+:APP_W]),
          .mz_dec_cnu_decided_p2_o (app_p2[lane*LANE_W+APP_W]),
          .mz_dec_cnu_changed_p2_o (changed[lane]),
          .mz_dec_cnu_kept_p2_o    (kept_p2[lane]),
          .mz_dec_cnu_decide_p2_o  (decide_p2[lane]),
          .mz_dec_cnu_reenable_p2_o(reenable_p2[lane])
      );
    end
  endgenerate

  assign mz_ddp_unsat_o   = |(parity & window_q);
  assign mz_ddp_changed_o = |(changed & window_q);

  // LANE COUNTS OF A WRITE
  wire [LANES-1:0] write_window = window_q & write_lanes;
  wire [ SH_W-1:0] kept_count;
  reg  [      2:1] same_q;

  mz_dec_popcount #(
      .WIDTH(LANES)
  ) u_kept_count (
      .clk                    (clk),
      .mz_dec_popcount_bits_i (kept_p2 & write_window),
      .mz_dec_popcount_count_o(kept_count)
  );

  // A kept lane is left unwritten only when its word keeps its rotation. The rotation flag is carried
  // beside the popcount instead of masking its input, so that the flag drives no second set of lane gates.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_q <= 2'd0;
    end else begin
      same_q <= {same_q[1], mz_dct_wr_same_i};
    end
  end

  assign mz_ddp_kept_count_o = same_q[2] ? kept_count : {SH_W{1'b0}};

  mz_dec_popcount #(
      .WIDTH(LANES)
  ) u_decide_count (
      .clk                    (clk),
      .mz_dec_popcount_bits_i (decide_p2 & write_window),
      .mz_dec_popcount_count_o(mz_ddp_decide_count_o)
  );

  mz_dec_popcount #(
      .WIDTH(LANES)
  ) u_reenable_count (
      .clk                    (clk),
      .mz_dec_popcount_bits_i (reenable_p2 & write_window),
      .mz_dec_popcount_count_o(mz_ddp_reenable_count_o)
  );

  // HARD-BIT READOUT
  // A check readout of the early-decision pass drains the packer into the CRC without showing
  // beats at the port.
  wire hb_valid;
  wire hb_ready = mz_eng_hb_ready_i || mz_dct_ro_check_i;

  assign mz_ddp_hb_valid_o = hb_valid && !mz_dct_ro_check_i;
  assign mz_ddp_hb_take_o  = hb_valid && hb_ready;

  mz_dec_hbpack #(
      .LANES(LANES)
  ) u_hbpack (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mz_dec_hbpack_start_i     (mz_dct_ro_start_i),
      .mz_dec_hbpack_zc_i        (mz_dct_cfg_zc_i),
      .mz_dec_hbpack_log2p_i     (mz_dct_cfg_log2p_i),
      .mz_dec_hbpack_kp_i        (mz_dct_cfg_kp_i),
      .mz_dec_hbpack_issue_i     (mz_dct_rd_en_i && mz_dct_rd_first_i && (mz_dct_rd_mode_i == MODE_READOUT)),
      .mz_dec_hbpack_credit_o    (mz_ddp_ro_credit_o),
      .mz_dec_hbpack_word_valid_i(s3_readout),
      .mz_dec_hbpack_word_i      (s3_word_q),
      .mz_dec_hbpack_word_bits_i (hard_s3),
      .mz_dec_hbpack_hb_valid_o  (hb_valid),
      .mz_dec_hbpack_hb_ready_i  (hb_ready),
      .mz_dec_hbpack_hb_data_o   (mz_ddp_hb_data_o),
      .mz_dec_hbpack_hb_nbits_o  (mz_ddp_hb_nbits_o),
      .mz_dec_hbpack_hb_last_o   (mz_ddp_hb_last_o)
  );

  // SOFT READOUT
  wire [LANES*APP_W-1:0] app_value_s3;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_app_value
      assign app_value_s3[lane*APP_W+:APP_W] = app_s3[lane*LANE_W+:APP_W];
    end
  endgenerate

  mz_dec_soft #(
      .LANES (LANES),
      .HARQ_W(HARQ_W),
      .LLR_W (LLR_W)
  ) u_soft (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mz_dec_soft_start_i      (mz_dct_ro_start_i),
      .mz_dec_soft_zc_i         (mz_dct_cfg_zc_i),
      .mz_dec_soft_log2p_i      (mz_dct_cfg_log2p_i),
      .mz_dec_soft_ncb_i        (mz_dct_cfg_ncb_i),
      .mz_dec_soft_cols_i       (mz_dct_cfg_cols_i),
      .mz_dec_soft_issue_i      ((mz_dct_rd_en_i && (mz_dct_rd_mode_i == MODE_SOFT)) || mz_dct_rd_skip_i),
      .mz_dec_soft_issue_first_i(mz_dct_rd_first_i),
      .mz_dec_soft_issue_last_i (mz_dct_rd_last_i),
      .mz_dec_soft_credit_o     (mz_ddp_so_credit_o),
      .mz_dec_soft_word_valid_i (s3_soft || s3_skip_q),
      .mz_dec_soft_word_i       (s3_word_q),
      .mz_dec_soft_app_i        (app_value_s3),
      .mz_dec_soft_input_i      (ib_q),
      .mz_dec_soft_so_valid_o   (mz_ddp_so_valid_o),
      .mz_dec_soft_so_ready_i   (mz_eng_so_ready_i),
      .mz_dec_soft_so_data_o    (mz_ddp_so_data_o),
      .mz_dec_soft_so_k_o       (mz_ddp_so_k_o),
      .mz_dec_soft_so_count_o   (mz_ddp_so_count_o),
      .mz_dec_soft_so_last_o    (mz_ddp_so_last_o),
      .mz_dec_soft_so_done_o    (mz_ddp_so_done_o)
  );

endmodule
