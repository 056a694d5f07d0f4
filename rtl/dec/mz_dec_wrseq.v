// Phase 2 sequencer: starts each sub-layer's Q reads and APP writes once its minima are final.
module mz_dec_wrseq #(
    parameter integer APP_AW = 7,
    parameter integer SH_W = 9,
    parameter integer Q_BANKS = 3,
    parameter integer MAX_DEG = 19,
    parameter integer ELIG_DELAY = 4,  // read issue of the last edge to the first Q read
    parameter integer Q_WRITE_DELAY = 4  // read issue of an edge to its Q store write
) (
    input wire clk,
    input wire rst_n,

    // read issue of a decode edge
    input wire              mz_dec_wrseq_issue_i,
    input wire [APP_AW-1:0] mz_dec_wrseq_issue_addr_i,
    input wire [  SH_W-1:0] mz_dec_wrseq_issue_rot_i,
    input wire              mz_dec_wrseq_issue_same_i,      // the word keeps its stored rotation
    input wire [       4:0] mz_dec_wrseq_issue_slot_i,      // in-row edge read
    input wire [       4:0] mz_dec_wrseq_issue_pos_i,       // read position in the sub-layer
    input wire [       4:0] mz_dec_wrseq_issue_wslot_i,     // in-row edge written at that position
    input wire [       4:0] mz_dec_wrseq_issue_deg_i,
    input wire [       1:0] mz_dec_wrseq_issue_bank_i,
    input wire              mz_dec_wrseq_issue_last_i,
    input wire              mz_dec_wrseq_issue_ipar_i,
    input wire              mz_dec_wrseq_issue_iter_last_i,

    // Q read
    output wire       mz_dec_wrseq_q_rd_en_o,
    output wire [1:0] mz_dec_wrseq_q_rd_bank_o,
    output wire [4:0] mz_dec_wrseq_q_rd_slot_o,
    output wire       mz_dec_wrseq_q_bypass_o,   // the slot is written by phase 1 in this cycle

    // APP write, two cycles after its Q read
    output wire              mz_dec_wrseq_wr_en_o,
    output wire [APP_AW-1:0] mz_dec_wrseq_wr_addr_o,
    output wire              mz_dec_wrseq_wr_next_en_o,    // write of the next cycle
    output wire [APP_AW-1:0] mz_dec_wrseq_wr_next_addr_o,
    output wire [  SH_W-1:0] mz_dec_wrseq_wr_rot_o,
    output wire              mz_dec_wrseq_wr_same_o,
    output wire              mz_dec_wrseq_wr_last_o,       // last write of a sub-layer
    output wire              mz_dec_wrseq_wr_iter_last_o,  // last write of an iteration
    output wire              mz_dec_wrseq_wr_ipar_o
);

  localparam integer SINFO_W = 1 + APP_AW + SH_W;

  // SUB-LAYER FIELDS
  localparam integer B_ITER_LAST = 0;
  localparam integer B_IPAR = 1;
  localparam integer B_SAME = 2;  // the first edge written is the last edge read
  localparam integer B_FIRST = 3;  // 5 bits, first edge written
  localparam integer B_DEG = 8;  // 5 bits
  localparam integer B_BANK = 13;  // 2 bits
  localparam integer SUB_W = 15;

  integer               i;

  // EDGE SLOT INFORMATION AND WRITE ORDER
  // One array per Q bank, so the read needs no address arithmetic. The write order is kept by
  // position, and the edge of the next position is looked up a cycle ahead. Reads go through copies
  // padded with zeros to every bank and slot number, so that no read passes the end.
  localparam integer BANK_SPAN = 4;
  localparam integer SLOT_SPAN = 32;

  wire    [SINFO_W-1:0] sinfo_read [0:BANK_SPAN-1];
  wire    [        4:0] order_first[0:BANK_SPAN-1];
  wire    [        4:0] order_next [0:BANK_SPAN-1];
  wire    [        1:0] sel_bank;
  wire    [        4:0] sel_slot;
  wire    [        4:0] sel_pos;

  genvar bank;
  genvar slot;

  generate
    for (bank = 0; bank < Q_BANKS; bank = bank + 1) begin : g_sinfo
      localparam [1:0] BANK = bank;

      reg  [SINFO_W-1:0] sinfo_q  [  0:MAX_DEG-1];
      reg  [        4:0] order_q  [  0:MAX_DEG-1];
      wire [SINFO_W-1:0] sinfo_all[0:SLOT_SPAN-1];
      wire [        4:0] order_all[0:SLOT_SPAN-1];

      always @(posedge clk) begin
        if (mz_dec_wrseq_issue_i && mz_dec_wrseq_issue_bank_i == BANK) begin
          sinfo_q[mz_dec_wrseq_issue_slot_i] <= {
            mz_dec_wrseq_issue_same_i, mz_dec_wrseq_issue_addr_i, mz_dec_wrseq_issue_rot_i
          };
          order_q[mz_dec_wrseq_issue_pos_i] <= mz_dec_wrseq_issue_wslot_i;
        end
      end

      for (slot = 0; slot < SLOT_SPAN; slot = slot + 1) begin : g_slot
        if (slot < MAX_DEG) begin : g_stored
          assign sinfo_all[slot] = sinfo_q[slot];
          assign order_all[slot] = order_q[slot];
        end else begin : g_pad
          assign sinfo_all[slot] = {SINFO_W{1'b0}};
          assign order_all[slot] = 5'd0;
        end
      end

      assign sinfo_read[bank]  = sinfo_all[sel_slot];
      assign order_first[bank] = order_q[0];
      assign order_next[bank]  = order_all[sel_pos+5'd1];
    end

    for (bank = Q_BANKS; bank < BANK_SPAN; bank = bank + 1) begin : g_sinfo_pad
      assign sinfo_read[bank]  = {SINFO_W{1'b0}};
      assign order_first[bank] = 5'd0;
      assign order_next[bank]  = 5'd0;
    end
  endgenerate

  // ELIGIBILITY
  reg [ELIG_DELAY:1] elig_valid_q;
  reg [SUB_W-1:0] elig_q[1:ELIG_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_valid_q <= {ELIG_DELAY{1'b0}};
    end else begin
      elig_valid_q[1] <= mz_dec_wrseq_issue_i && mz_dec_wrseq_issue_last_i;
      for (i = 2; i <= ELIG_DELAY; i = i + 1) begin
        elig_valid_q[i] <= elig_valid_q[i-1];
      end
    end
  end

  // Every row has at least two edges, so position 0 of the order is in place by the last read.
  wire [4:0] issue_first = order_first[mz_dec_wrseq_issue_bank_i];
  wire       issue_same = (mz_dec_wrseq_issue_slot_i == issue_first);

  always @(posedge clk) begin
    elig_q[1] <= {
      mz_dec_wrseq_issue_bank_i,
      mz_dec_wrseq_issue_deg_i,
      issue_first,
      issue_same,
      mz_dec_wrseq_issue_ipar_i,
      mz_dec_wrseq_issue_iter_last_i
    };
    for (i = 2; i <= ELIG_DELAY; i = i + 1) begin
      elig_q[i] <= elig_q[i-1];
    end
  end

  wire             elig = elig_valid_q[ELIG_DELAY];
  wire [SUB_W-1:0] elig_entry = elig_q[ELIG_DELAY];

  // SUB-LAYER ORDER
  // At most Q_BANKS sub-layers are open, so the waiting list never overflows.
  reg  [SUB_W-1:0] wait_q                                                         [0:Q_BANKS-1];
  reg  [      1:0] wait_count_q;
  reg              cur_valid_q;
  reg  [SUB_W-1:0] cur_q;
  reg  [      4:0] cur_pos_q;
  reg  [      4:0] cur_slot_q;

  wire             from_wait = !cur_valid_q && (wait_count_q != 2'd0);
  wire             from_elig = !cur_valid_q && (wait_count_q == 2'd0) && elig;
  wire             sel_valid = cur_valid_q || from_wait || from_elig;
  wire [SUB_W-1:0] sel = cur_valid_q ? cur_q : from_wait ? wait_q[0] : elig_entry;
  assign sel_pos  = cur_valid_q ? cur_pos_q : 5'd0;
  assign sel_slot = cur_valid_q ? cur_slot_q : sel[B_FIRST+:5];
  assign sel_bank = sel[B_BANK+:2];
  wire [4:0] sel_deg = sel[B_DEG+:5];
  wire sel_ipar = sel[B_IPAR];
  wire sel_iter_last = sel[B_ITER_LAST];
  wire sel_last = (sel_pos == sel_deg - 5'd1);
  wire wait_push = elig && !from_elig;

  // Q STORE BYPASS
  // A sub-layer taken as soon as it is eligible reads its first Q slot while phase 1 writes its last
  // read edge, which is the same slot when the orders share that edge. The flag is formed a cycle
  // early from the selection of the next cycle, so it leaves a flop.
  wire [1:0] wait_count_next = wait_count_q + wait_push - from_wait;
  wire cur_valid_next = sel_valid && !sel_last;
  wire       bypass_next = (ELIG_DELAY == Q_WRITE_DELAY) && elig_valid_q[ELIG_DELAY-1] &&
      elig_q[ELIG_DELAY-1][B_SAME] && !cur_valid_next && (wait_count_next == 2'd0);
  reg bypass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= 2'd0;
      cur_valid_q  <= 1'b0;
      cur_q        <= {SUB_W{1'b0}};
      cur_pos_q    <= 5'd0;
      cur_slot_q   <= 5'd0;
      bypass_q     <= 1'b0;
    end else begin
      wait_count_q <= wait_count_next;
      cur_valid_q  <= cur_valid_next;
      bypass_q     <= bypass_next;
      if (sel_valid) begin
        cur_q      <= sel;
        cur_pos_q  <= sel_pos + 5'd1;
        cur_slot_q <= order_next[sel_bank];
      end
    end
  end

  genvar entry;

  generate
    for (entry = 0; entry < Q_BANKS; entry = entry + 1) begin : g_wait
      localparam [1:0] INDEX = entry;
      localparam integer ABOVE = (entry + 1 < Q_BANKS) ? entry + 1 : entry;

      always @(posedge clk) begin
        if (from_wait && wait_push && wait_count_q == INDEX + 2'd1) begin
          wait_q[entry] <= elig_entry;
        end else if (from_wait) begin
          wait_q[entry] <= wait_q[ABOVE];
        end else if (wait_push && wait_count_q == INDEX) begin
          wait_q[entry] <= elig_entry;
        end
      end
    end
  endgenerate

  // Q READ, NEW APP VALUE, APP WRITE
  reg               p1_valid_q;
  reg [SINFO_W-1:0] p1_info_q;
  reg               p1_last_q;
  reg               p1_iter_last_q;
  reg               p1_ipar_q;
  reg               p2_valid_q;
  reg [SINFO_W-1:0] p2_info_q;
  reg               p2_last_q;
  reg               p2_iter_last_q;
  reg               p2_ipar_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= sel_valid;
      p2_valid_q <= p1_valid_q;
    end
  end

  always @(posedge clk) begin
    p1_info_q      <= sinfo_read[sel_bank];
    p1_last_q      <= sel_last;
    p1_iter_last_q <= sel_iter_last && sel_last;
    p1_ipar_q      <= sel_ipar;
    p2_info_q      <= p1_info_q;
    p2_last_q      <= p1_last_q;
    p2_iter_last_q <= p1_iter_last_q;
    p2_ipar_q      <= p1_ipar_q;
  end

  assign mz_dec_wrseq_q_rd_en_o = sel_valid;
  assign mz_dec_wrseq_q_rd_bank_o = sel_bank;
  assign mz_dec_wrseq_q_rd_slot_o = sel_slot;
  assign mz_dec_wrseq_q_bypass_o = bypass_q;
  assign mz_dec_wrseq_wr_en_o = p2_valid_q;
  assign mz_dec_wrseq_wr_addr_o = p2_info_q[SINFO_W-2:SH_W];
  assign mz_dec_wrseq_wr_next_en_o = p1_valid_q;
  assign mz_dec_wrseq_wr_next_addr_o = p1_info_q[SINFO_W-2:SH_W];
  assign mz_dec_wrseq_wr_rot_o = p2_info_q[SH_W-1:0];
  assign mz_dec_wrseq_wr_same_o = p2_info_q[SINFO_W-1];
  assign mz_dec_wrseq_wr_last_o = p2_last_q;
  assign mz_dec_wrseq_wr_iter_last_o = p2_iter_last_q;
  assign mz_dec_wrseq_wr_ipar_o = p2_ipar_q;

endmodule
