// Descriptor consistency checks, all but the tag check, over a few cycles.
module mz_jfe_check (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         mz_jfe_check_start_i,  // pulse
    input  wire [511:0] mz_jfe_check_desc_i,
    output reg          mz_jfe_check_done_o,     // pulse
    output wire [ 16:1] mz_jfe_check_fail_o,     // bit i: check i failed, bit 9 never set here
    output wire [  7:0] mz_jfe_check_sched_o,    // C', blocks of the carried groups
    output wire         mz_jfe_check_partial_o   // a group below M is not carried
);

`include "mz_defs.vh"

  localparam STEPS = 8;  // two dividend bits per step
  localparam STEP_W = 4;

  // One bit per lifting size Zc = a 2^j with a in {2, 3, 5, 7, 9, 11, 13, 15} and Zc <= 384.
  function [511:0] lifting_sizes;
    input integer max_size;
    integer base;
    integer scale;
    integer size;
    begin
      lifting_sizes = 512'd0;
      for (base = 2; base <= 15; base = base + 1) begin
        if (base == 2 || base % 2 == 1) begin
          for (scale = 0; scale < 8; scale = scale + 1) begin
            size = base << scale;
            if (size <= max_size) begin
              lifting_sizes[size] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  localparam [511:0] LIFTING = lifting_sizes(MZ_MAX_ZC);

  // FIELDS
  reg  [   1:0] op_q;
  reg           bg_q;
  reg  [   8:0] zc_q;
  reg  [   7:0] c_q;
  reg  [  15:0] kp_q;
  reg  [  15:0] k_q;
  reg  [  15:0] f_q;
  reg  [  15:0] ncb_q;
  reg  [  23:0] tbs_q;
  reg  [   7:0] ea_count_q;
  reg  [  15:0] ea_q;
  reg  [  15:0] eb_q;
  reg  [   3:0] qm_q;
  reg           align_bad_q;
  reg           iter_bad_q;
  reg           keep_bad_q;
  reg           busy_q;
  reg  [STEP_W-1:0] step_q;
  reg  [   3:0] ea_rem_q;
  reg  [   3:0] eb_rem_q;
  reg  [  16:0] segment_q;
  reg  [  24:0] product_q;
  reg           cbg_en_q;
  reg  [   3:0] cbg_max_q;
  reg  [   7:0] cbgti_q;
  reg  [   7:0] carried_q;     // CBGTI bits of groups not yet summed
  reg  [   3:0] group_q;       // first group of the pair summed in this step
  reg  [   7:0] sched_q;

  wire [ 511:0] d = mz_jfe_check_desc_i;

  // REMAINDER STEP
  function [3:0] reduce;
    input [4:0] value;
    input [3:0] divisor;
    begin
      reduce = (value >= {1'b0, divisor}) ? (value[3:0] - divisor) : value[3:0];
    end
  endfunction

  reg  [15:0] ea_shift_q;  // dividend bits not yet taken, most significant first
  reg  [15:0] eb_shift_q;
  wire [ 1:0] ea_bits = ea_shift_q[15:14];
  wire [ 1:0] eb_bits = eb_shift_q[15:14];
  wire [ 3:0] ea_half = reduce({ea_rem_q, ea_bits[1]}, qm_q);
  wire [ 3:0] eb_half = reduce({eb_rem_q, eb_bits[1]}, qm_q);
  wire [ 3:0] ea_next = reduce({ea_half, ea_bits[0]}, qm_q);
  wire [ 3:0] eb_next = reduce({eb_half, eb_bits[0]}, qm_q);

  // GROUP SIZES
  // The divider runs in steps 0 to 3 and holds its result from step 4, where the sum of two groups
  // a step begins.
  wire [3:0] group_count;  // M = min(N, C)
  wire [7:0] group_size;   // floor(C / M)
  wire [3:0] group_rem;    // C mod M
  /* verilator lint_off UNUSEDSIGNAL */
  wire       divide_done;  // always in step 4
  /* verilator lint_on UNUSEDSIGNAL */
  wire       summing = step_q[2];

  mz_cbg_divide u_divide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_cbg_divide_start_i(mz_jfe_check_start_i),
      .mz_cbg_divide_c_i    (d[MZ_D_C+:8]),
      .mz_cbg_divide_n_i    (d[MZ_D_CBG_MAX+:4]),
      .mz_cbg_divide_done_o (divide_done),
      .mz_cbg_divide_m_o    (group_count),
      .mz_cbg_divide_k2_o   (group_size),
      .mz_cbg_divide_m1_o   (group_rem)
  );

  function [7:0] group_blocks;
    input carried;
    input [3:0] group;
    input [3:0] groups;
    input [3:0] longer;  // groups below this one hold one block more
    input [7:0] size;
    begin
      if (carried && (group < groups)) begin
        group_blocks = size + {7'd0, group < longer};
      end else begin
        group_blocks = 8'd0;
      end
    end
  endfunction

  wire [7:0] pair_even = group_blocks(carried_q[0], group_q, group_count, group_rem, group_size);
  wire [7:0] pair_odd = group_blocks(carried_q[1], group_q + 4'd1, group_count, group_rem,
                                     group_size);

  // C (K' - L), with K' - L taken as signed
  // The segment is registered in every busy step before the product, because C also sets its offset.
  // The product of the last step is exact because C and K' hold for the whole check.
  wire        multi = (c_q > 8'd1);
  wire [16:0] segment = {1'b0, kp_q} - (multi ? 17'd24 : 17'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q                <= 2'd0;
      bg_q                <= 1'b0;
      zc_q                <= 9'd0;
      c_q                 <= 8'd0;
      kp_q                <= 16'd0;
      k_q                 <= 16'd0;
      f_q                 <= 16'd0;
      ncb_q               <= 16'd0;
      tbs_q               <= 24'd0;
      ea_count_q          <= 8'd0;
      ea_q                <= 16'd0;
      eb_q                <= 16'd0;
      qm_q                <= 4'd0;
      align_bad_q         <= 1'b0;
      iter_bad_q          <= 1'b0;
      keep_bad_q          <= 1'b0;
      busy_q              <= 1'b0;
      step_q              <= {STEP_W{1'b0}};
      ea_rem_q            <= 4'd0;
      ea_shift_q          <= 16'd0;
      eb_shift_q          <= 16'd0;
      eb_rem_q            <= 4'd0;
      segment_q           <= 17'd0;
      product_q           <= 25'd0;
      cbg_en_q            <= 1'b0;
      cbg_max_q           <= 4'd0;
      cbgti_q             <= 8'd0;
      carried_q           <= 8'd0;
      group_q             <= 4'd0;
      sched_q             <= 8'd0;
      mz_jfe_check_done_o <= 1'b0;
    end else begin
      mz_jfe_check_done_o <= 1'b0;
      if (mz_jfe_check_start_i) begin
        op_q        <= d[MZ_D_OP+:2];
        bg_q        <= d[MZ_D_BG];
        zc_q        <= d[MZ_D_ZC+:9];
        c_q         <= d[MZ_D_C+:8];
        kp_q        <= d[MZ_D_KP+:16];
        k_q         <= d[MZ_D_K+:16];
        f_q         <= d[MZ_D_F+:16];
        ncb_q       <= d[MZ_D_NCB+:16];
        tbs_q       <= d[MZ_D_TBS+:24];
        ea_count_q  <= d[MZ_D_EA_COUNT+:8];
        ea_q        <= d[MZ_D_EA+:16];
        eb_q        <= d[MZ_D_EB+:16];
        qm_q        <= d[MZ_D_QM+:4];
        align_bad_q <= (d[MZ_D_HARQ_ADDR+:6] | d[MZ_D_IN_ADDR+:6] | d[MZ_D_OUT_ADDR+:6] |
                        d[MZ_D_CBS_ADDR+:6]) != 6'd0;
        iter_bad_q  <= (d[MZ_D_MAX_ITER+:8] == 8'd0) ||
            (d[MZ_D_ED_EN] && (d[MZ_D_ED_LIMIT+:8] == 8'd0));
        keep_bad_q  <= d[MZ_D_HARQ_KEEP] && !d[MZ_D_HARQ_EN];
        busy_q      <= 1'b1;
        step_q      <= {STEP_W{1'b0}};
        ea_rem_q    <= 4'd0;
        ea_shift_q  <= d[MZ_D_EA+:16];
        eb_shift_q  <= d[MZ_D_EB+:16];
        eb_rem_q    <= 4'd0;
        cbg_en_q    <= d[MZ_D_CBG_EN];
        cbg_max_q   <= d[MZ_D_CBG_MAX+:4];
        cbgti_q     <= d[MZ_D_CBGTI+:8];
        carried_q   <= d[MZ_D_CBGTI+:8];
        group_q     <= 4'd0;
        sched_q     <= 8'd0;
      end else if (busy_q) begin
        if (summing) begin
          sched_q   <= sched_q + pair_even + pair_odd;
          carried_q <= carried_q >> 2;
          group_q   <= group_q + 4'd2;
        end
        ea_rem_q   <= ea_next;
        ea_shift_q <= ea_shift_q << 2;
        eb_shift_q <= eb_shift_q << 2;
        eb_rem_q  <= eb_next;
        segment_q <= segment;
        product_q <= c_q * segment_q;
        step_q    <= step_q + 1'b1;
        if (step_q == STEPS[STEP_W-1:0] - 1'b1) begin
          busy_q              <= 1'b0;
          mz_jfe_check_done_o <= 1'b1;
        end
      end
    end
  end

  // CHECKS
  wire [15:0] zc_wide = {7'd0, zc_q};
  wire [15:0] k_expected = bg_q ? ((zc_wide << 3) + (zc_wide << 1)) :
      ((zc_wide << 4) + (zc_wide << 2) + (zc_wide << 1));
  wire [16:0] n_value = bg_q ? ({1'b0, zc_wide << 5} + {1'b0, zc_wide << 4} + {1'b0, zc_wide << 1}) :
      ({1'b0, zc_wide << 6} + {1'b0, zc_wide << 1});
  // With K' at most 2Zc the filler range starts at 0, so NCB must pass K - 2Zc to hold a bit to send.
  wire        kp_punctured = (kp_q <= (zc_wide << 1));
  wire [16:0] ncb_min = {1'b0, k_q} - {1'b0, zc_wide << 1} + {16'd0, kp_punctured};
  wire [ 4:0] tb_crc = (tbs_q > 24'd3824) ? 5'd24 : 5'd16;  // L_TB
  wire [24:0] tbs_total = {1'b0, tbs_q} + {20'd0, tb_crc};
  // The transport-block CRC must lie in the last block alone
  wire        crc_split = multi && (segment[15:0] < {11'd0, tb_crc});

  function e_bad;
    input [15:0] e;
    input [3:0] remainder;
    input [3:0] qm;
    begin
      // a zero QM takes only E = 0 as its multiple
      e_bad = (e < {12'd0, qm}) || (e > MZ_MAX_E[15:0]) ||
          ((qm == 4'd0) ? (e != 16'd0) : (remainder != 4'd0));
    end
  endfunction

  wire qm_bad = !((qm_q == 4'd1) || (qm_q == 4'd2) || (qm_q == 4'd4) || (qm_q == 4'd6) ||
                  (qm_q == 4'd8));

  assign mz_jfe_check_fail_o[1] = (op_q > MZ_OP_ENCODE);
  assign mz_jfe_check_fail_o[2] = !LIFTING[zc_q];
  assign mz_jfe_check_fail_o[3] = (k_q != k_expected);
  assign mz_jfe_check_fail_o[4] = (kp_q > k_q) || (f_q != k_q - kp_q);
  assign mz_jfe_check_fail_o[5] = (c_q == 8'd0) || (tbs_q == 24'd0) || (tbs_q[2:0] != 3'd0) ||
      segment[16] || (segment[2:0] != 3'd0) || (product_q != tbs_total) || crc_split;
  // CBG checks
  wire [7:0] below_groups = (group_count >= 4'd8) ? 8'hFF : ((8'd1 << group_count) - 8'd1);
  wire       cbg_max_bad = !((cbg_max_q == 4'd2) || (cbg_max_q == 4'd4) || (cbg_max_q == 4'd6) ||
                             (cbg_max_q == 4'd8));
  wire [7:0] sched = cbg_en_q ? sched_q : c_q;

  assign mz_jfe_check_sched_o = sched;
  assign mz_jfe_check_partial_o = cbg_en_q && ((cbgti_q | ~below_groups) != 8'hFF);

  assign mz_jfe_check_fail_o[6] = e_bad(ea_q, ea_rem_q, qm_q) || e_bad(eb_q, eb_rem_q, qm_q) ||
      (ea_count_q > sched);
  assign mz_jfe_check_fail_o[7] = qm_bad;
  assign mz_jfe_check_fail_o[8] = align_bad_q;
  assign mz_jfe_check_fail_o[9] = 1'b0;
  assign mz_jfe_check_fail_o[10] = ({1'b0, ncb_q} < ncb_min) || ({1'b0, ncb_q} > n_value);
  assign mz_jfe_check_fail_o[11] = iter_bad_q && (op_q == MZ_OP_DECODE);
  assign mz_jfe_check_fail_o[12] = keep_bad_q && (op_q == MZ_OP_DECODE);
  assign mz_jfe_check_fail_o[13] = cbg_en_q && cbg_max_bad;
  assign mz_jfe_check_fail_o[14] = cbg_en_q && (cbgti_q == 8'd0);
  assign mz_jfe_check_fail_o[15] = cbg_en_q && ((cbgti_q & ~below_groups) != 8'd0);
  assign mz_jfe_check_fail_o[16] = cbg_en_q && (ea_count_q > sched_q);

endmodule
