// Offset min-sum check processor of one lane.
module mz_dec_cnu #(
    parameter integer APP_W = 10,
    parameter integer Q_BANKS = 3,
    parameter integer MAX_DEG = 19,
    parameter integer MAG_W = 7,
    parameter integer SLOT_W = 5,
    parameter integer MSG_W = 2 * MAG_W + SLOT_W + MAX_DEG,  // derived, never overridden
    parameter integer QE_W = APP_W + 2  // derived, never overridden
) (
    input wire clk,

    // old message of the sub-layer, loaded with its first edge
    input wire              mz_dec_cnu_load_old_s2_i,
    input wire [ MSG_W-1:0] mz_dec_cnu_old_msg_s2_i,
    input wire [SLOT_W-1:0] mz_dec_cnu_slot_s2_i,

    // phase 1 edge
    input  wire [ APP_W-1:0] mz_dec_cnu_app_s3_i,
    input  wire              mz_dec_cnu_decided_s3_i,
    input  wire              mz_dec_cnu_update_s4_i,
    input  wire              mz_dec_cnu_first_s4_i,
    input  wire              mz_dec_cnu_last_s4_i,
    input  wire [SLOT_W-1:0] mz_dec_cnu_slot_s4_i,
    input  wire [       1:0] mz_dec_cnu_bank_s4_i,
    output wire [  QE_W-1:0] mz_dec_cnu_q_entry_s4_o,  // {old hard bit, decided, Q}
    output wire              mz_dec_cnu_parity_s5_o,

    // compressed message of a finished sub-layer
    input  wire [      2:0] mz_dec_cnu_offset_i,
    input  wire [      1:0] mz_dec_cnu_cm_bank_i,
    output wire [MSG_W-1:0] mz_dec_cnu_cm_msg_o,

    // early decision, stable during an iteration
    input wire             mz_dec_cnu_decide_en_i,
    input wire             mz_dec_cnu_release_i,    // every decided bit is re-enabled by its write
    input wire [APP_W-1:0] mz_dec_cnu_threshold_i,  // below the largest APP magnitude
    input wire [APP_W-1:0] mz_dec_cnu_t0_i,

    // phase 2 edge
    input  wire [       1:0] mz_dec_cnu_bank_t_i,      // with the Q read
    input  wire [SLOT_W-1:0] mz_dec_cnu_slot_t_i,
    input  wire              mz_dec_cnu_bypass_t_i,    // take the Q entry written in this cycle
    input  wire              mz_dec_cnu_update_p1_i,
    input  wire [  QE_W-1:0] mz_dec_cnu_q_entry_p1_i,
    output wire [ APP_W-1:0] mz_dec_cnu_app_p2_o,
    output wire              mz_dec_cnu_decided_p2_o,
    output wire              mz_dec_cnu_changed_p2_o,
    output wire              mz_dec_cnu_kept_p2_o,     // decided and left as it is
    output wire              mz_dec_cnu_decide_p2_o,
    output wire              mz_dec_cnu_reenable_p2_o
);

  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam signed [APP_W:0] APP_MAX = (1 <<< (APP_W - 1)) - 1;
  localparam signed [APP_W:0] APP_MIN = -APP_MAX;

  // Reads by bank or slot number go through copies padded with zeros to every number, so that no read
  // passes the end of an array. Bank 3 never occurs, and nor do slots past the largest degree.
  localparam integer BANK_SPAN = 4;
  localparam integer SLOT_SPAN = 1 << SLOT_W;

  // MESSAGE FIELDS
  localparam integer M_MIN1 = 0;
  localparam integer M_MIN2 = MAG_W;
  localparam integer M_INDEX = 2 * MAG_W;
  localparam integer M_SIGNS = 2 * MAG_W + SLOT_W;

  function [APP_W-1:0] saturate;
    input signed [APP_W:0] value;
    begin
      if (value > APP_MAX) begin
        saturate = APP_MAX[APP_W-1:0];
      end else if (value < APP_MIN) begin
        saturate = APP_MIN[APP_W-1:0];
      end else begin
        saturate = value[APP_W-1:0];
      end
    end
  endfunction

  function [MAG_W-1:0] less_offset;
    input [MAG_W-1:0] magnitude;
    input [2:0] offset;
    begin
      less_offset = (magnitude > {{(MAG_W - 3) {1'b0}}, offset}) ?
          magnitude - {{(MAG_W - 3) {1'b0}}, offset} : {MAG_W{1'b0}};
    end
  endfunction

  // OLD MESSAGE
  // The old message of the edge is rebuilt a stage early, from the check memory word itself for the
  // first edge of a sub-layer.
  reg  [  MSG_W-1:0] old_msg_q;
  reg  [  MAG_W-1:0] old_mag_s3_q;
  reg                old_negative_s3_q;

  wire [  MSG_W-1:0] old_msg = mz_dec_cnu_load_old_s2_i ? mz_dec_cnu_old_msg_s2_i : old_msg_q;
  wire [SLOT_SPAN-1:0] old_signs = {{(SLOT_SPAN - MAX_DEG) {1'b0}}, old_msg[M_SIGNS+:MAX_DEG]};

  always @(posedge clk) begin
    old_msg_q         <= old_msg;
    old_mag_s3_q      <= (mz_dec_cnu_slot_s2_i == old_msg[M_INDEX+:SLOT_W]) ? old_msg[M_MIN2+:MAG_W] : old_msg[M_MIN1+:MAG_W];
    old_negative_s3_q <= old_signs[mz_dec_cnu_slot_s2_i];
  end

  // Q AND MAGNITUDE
  wire signed [APP_W:0] old_abs = $signed({{(APP_W + 1 - MAG_W) {1'b0}}, old_mag_s3_q});
  wire signed [APP_W:0] old_value = old_negative_s3_q ? -old_abs : old_abs;
  wire signed [APP_W:0] q_full = $signed({mz_dec_cnu_app_s3_i[APP_W-1], mz_dec_cnu_app_s3_i}) - old_value;
  wire [APP_W-1:0] q_value = saturate(q_full);
  wire q_negative = q_value[APP_W-1];
  wire [APP_W-1:0] q_abs = q_negative ? -q_value : q_value;
  wire [MAG_W-1:0] q_mag = (q_abs > {{(APP_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX : q_abs[MAG_W-1:0];

  reg [APP_W-1:0] q_s4_q;
  reg [MAG_W-1:0] mag_s4_q;
  reg hard_s4_q;
  reg decided_s4_q;

  always @(posedge clk) begin
    q_s4_q       <= q_value;
    mag_s4_q     <= q_mag;
    hard_s4_q    <= mz_dec_cnu_app_s3_i[APP_W-1];
    decided_s4_q <= mz_dec_cnu_decided_s3_i;
  end

  assign mz_dec_cnu_q_entry_s4_o = {hard_s4_q, decided_s4_q, q_s4_q};

  // RUNNING MINIMA PER BANK
  // The minima are kept after the offset. The offset is monotonic, so the messages come out the same as
  // from raw minima, including where the offset makes two magnitudes equal.
  reg  [  MAG_W-1:0] min1_q                                   [0:Q_BANKS-1];
  reg  [  MAG_W-1:0] min2_q                                   [0:Q_BANKS-1];
  reg  [ SLOT_W-1:0] index_q                                  [0:Q_BANKS-1];
  reg                negative_q                               [0:Q_BANKS-1];
  reg                parity_q;
  reg                parity_done_q                            [0:Q_BANKS-1];
  reg  [MAX_DEG-1:0] signs_q;
  reg  [MAX_DEG-1:0] signs_done_q;

  wire [  MAG_W-1:0] min1_all                                 [0:BANK_SPAN-1];
  wire [  MAG_W-1:0] min2_all                                 [0:BANK_SPAN-1];
  wire [ SLOT_W-1:0] index_all                                [0:BANK_SPAN-1];
  wire               negative_all                             [0:BANK_SPAN-1];
  wire               parity_done_all                          [0:BANK_SPAN-1];

  genvar bank;

  generate
    for (bank = 0; bank < BANK_SPAN; bank = bank + 1) begin : g_bank
      if (bank < Q_BANKS) begin : g_used
        assign min1_all[bank]        = min1_q[bank];
        assign min2_all[bank]        = min2_q[bank];
        assign index_all[bank]       = index_q[bank];
        assign negative_all[bank]    = negative_q[bank];
        assign parity_done_all[bank] = parity_done_q[bank];
      end else begin : g_pad
        assign min1_all[bank]        = {MAG_W{1'b0}};
        assign min2_all[bank]        = {MAG_W{1'b0}};
        assign index_all[bank]       = {SLOT_W{1'b0}};
        assign negative_all[bank]    = 1'b0;
        assign parity_done_all[bank] = 1'b0;
      end
    end
  endgenerate

  wire [  MAG_W-1:0] run_min1 = min1_all[mz_dec_cnu_bank_s4_i];
  wire [  MAG_W-1:0] run_min2 = min2_all[mz_dec_cnu_bank_s4_i];
  wire               s4_negative = q_s4_q[APP_W-1];
  wire [  MAG_W-1:0] s4_mag = less_offset(mag_s4_q, mz_dec_cnu_offset_i);

  always @(posedge clk) begin
    if (mz_dec_cnu_update_s4_i) begin
      if (mz_dec_cnu_first_s4_i) begin
        min1_q[mz_dec_cnu_bank_s4_i]     <= s4_mag;
        min2_q[mz_dec_cnu_bank_s4_i]     <= MAG_MAX;
        index_q[mz_dec_cnu_bank_s4_i]    <= mz_dec_cnu_slot_s4_i;
        negative_q[mz_dec_cnu_bank_s4_i] <= s4_negative;
      end else begin
        if (s4_mag < run_min1) begin
          min1_q[mz_dec_cnu_bank_s4_i]  <= s4_mag;
          min2_q[mz_dec_cnu_bank_s4_i]  <= run_min1;
          index_q[mz_dec_cnu_bank_s4_i] <= mz_dec_cnu_slot_s4_i;
        end else if (s4_mag < run_min2) begin
          min2_q[mz_dec_cnu_bank_s4_i] <= s4_mag;
        end
        negative_q[mz_dec_cnu_bank_s4_i] <= negative_all[mz_dec_cnu_bank_s4_i] ^ s4_negative;
      end
    end
  end

  // The sign vector and parity are not banked: the next sub-layer restarts them no earlier than the
  // cycle after this one's last edge, when the check memory write has already taken a copy.
  wire [MAX_DEG-1:0] slot_bit = {{(MAX_DEG - 1) {1'b0}}, 1'b1} << mz_dec_cnu_slot_s4_i;
  wire [MAX_DEG-1:0] signs_next = (mz_dec_cnu_first_s4_i ? {MAX_DEG{1'b0}} : signs_q) | (s4_negative ? slot_bit : {MAX_DEG{1'b0}});
  wire parity_next = (mz_dec_cnu_first_s4_i ? 1'b0 : parity_q) ^ hard_s4_q;

  // Phase 2 of a sub-layer runs beside phase 1 of the next, so its parity for the re-enable is banked.
  always @(posedge clk) begin
    if (mz_dec_cnu_update_s4_i) begin
      signs_q  <= signs_next;
      parity_q <= parity_next;
      if (mz_dec_cnu_last_s4_i) begin
        signs_done_q <= signs_next;
        parity_done_q[mz_dec_cnu_bank_s4_i] <= parity_next;
      end
    end
  end

  assign mz_dec_cnu_parity_s5_o = parity_q;

  // CHECK MEMORY WORD
  // Stored signs are the signs of the new messages, so rebuilding an old message needs no sign total.
  assign mz_dec_cnu_cm_msg_o[M_MIN1+:MAG_W] = min1_all[mz_dec_cnu_cm_bank_i];
  assign mz_dec_cnu_cm_msg_o[M_MIN2+:MAG_W] = min2_all[mz_dec_cnu_cm_bank_i];
  assign mz_dec_cnu_cm_msg_o[M_INDEX+:SLOT_W] = index_all[mz_dec_cnu_cm_bank_i];
  assign mz_dec_cnu_cm_msg_o[M_SIGNS+:MAX_DEG] = signs_done_q ^ {MAX_DEG{negative_all[mz_dec_cnu_cm_bank_i]}};

  // PHASE 2
  // Each lane keeps its own copy of the bank and slot, so the wide selection below starts at a local flop.
  // The copies are under dont_touch because synthesis otherwise joins the equal flops of all lanes.
  (* dont_touch = "true" *) reg [       1:0] bank_p1_q;
  (* dont_touch = "true" *) reg [SLOT_W-1:0] slot_p1_q;
  (* dont_touch = "true" *) reg              bypass_p1_q;
  reg  [  QE_W-1:0] bypass_entry_q;
  reg               release_p1_q;

  // The parity of the sub-layer is taken with the Q read, from phase 1 itself when its last edge
  // finishes in that cycle, so that the wide stage below does not select it by bank. A decided bit
  // is released by an unsatisfied check, or by any write while early decision is off.
  wire              parity_finish = mz_dec_cnu_update_s4_i && mz_dec_cnu_last_s4_i && (mz_dec_cnu_bank_s4_i == mz_dec_cnu_bank_t_i);

  always @(posedge clk) begin
    bank_p1_q <= mz_dec_cnu_bank_t_i;
    slot_p1_q <= mz_dec_cnu_slot_t_i;
    bypass_p1_q <= mz_dec_cnu_bypass_t_i;
    release_p1_q <= (parity_finish ? parity_next : parity_done_all[mz_dec_cnu_bank_t_i]) || mz_dec_cnu_release_i;
    if (mz_dec_cnu_bypass_t_i) begin
      bypass_entry_q <= mz_dec_cnu_q_entry_s4_o;
    end
  end

  wire [QE_W-1:0] p1_entry = bypass_p1_q ? bypass_entry_q : mz_dec_cnu_q_entry_p1_i;
  wire [APP_W-1:0] p1_q = p1_entry[APP_W-1:0];
  wire p1_decided = p1_entry[QE_W-2];
  wire p1_old_hard = p1_entry[QE_W-1];
  wire [MAG_W-1:0] new_mag = (slot_p1_q == index_all[bank_p1_q]) ? min2_all[bank_p1_q] : min1_all[bank_p1_q];
  wire new_negative = negative_all[bank_p1_q] ^ p1_q[APP_W-1];
  wire signed [APP_W:0] new_abs = $signed({{(APP_W + 1 - MAG_W) {1'b0}}, new_mag});
  wire signed [APP_W:0] new_value = new_negative ? -new_abs : new_abs;

  // EARLY DECISION
  // A released bit is re-enabled from s T0 instead of its forced value, and that write takes no
  // decision. A decided bit of a satisfied check keeps its forced value during the pass.
  wire reenable = p1_decided && release_p1_q;
  wire kept = p1_decided && !release_p1_q;
  wire signed [APP_W:0] t0_abs = $signed({1'b0, mz_dec_cnu_t0_i});
  wire signed [APP_W:0] base = reenable ? (p1_old_hard ? -t0_abs : t0_abs) : $signed({p1_q[APP_W-1], p1_q});
  wire signed [APP_W:0] app_full = base + new_value;

  reg [APP_W-1:0] app_p2_q;
  reg old_hard_p2_q;
  reg kept_p2_q;
  reg fresh_p2_q;  // not decided when read, so the write may decide it
  reg reenable_p2_q;

  always @(posedge clk) begin
    if (mz_dec_cnu_update_p1_i) begin
      app_p2_q      <= saturate(app_full);
      old_hard_p2_q <= p1_old_hard;
      kept_p2_q     <= kept;
      fresh_p2_q    <= !p1_decided;
      reenable_p2_q <= reenable;
    end
  end

  // The decision is taken on the saturated value in the write cycle, off the adder's stage. Below the
  // largest magnitude the threshold gives the same decisions as on the full sum. The magnitude of a
  // negative value is above the threshold when its complement is at or above it.
  wire app_negative = app_p2_q[APP_W-1];
  wire over = app_negative ? (~app_p2_q >= mz_dec_cnu_threshold_i) : (app_p2_q > mz_dec_cnu_threshold_i);
  wire decide = mz_dec_cnu_decide_en_i && fresh_p2_q && over;
  wire forced_negative = kept_p2_q ? old_hard_p2_q : app_negative;
  wire [APP_W-1:0] forced = forced_negative ? APP_MIN[APP_W-1:0] : APP_MAX[APP_W-1:0];

  assign mz_dec_cnu_app_p2_o = (kept_p2_q || decide) ? forced : app_p2_q;
  assign mz_dec_cnu_decided_p2_o = kept_p2_q || decide;
  assign mz_dec_cnu_changed_p2_o = !kept_p2_q && (app_negative ^ old_hard_p2_q);
  assign mz_dec_cnu_kept_p2_o = kept_p2_q;
  assign mz_dec_cnu_decide_p2_o = decide;
  assign mz_dec_cnu_reenable_p2_o = reenable_p2_q;

endmodule
