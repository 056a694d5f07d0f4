// Descriptor check results of mz_jfe_check against the rules of the interface, worked out again.
module mz_jfe_check_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic [511:0] desc,
    input logic         done,
    input logic [ 16:1] fail,
    input logic [  7:0] sched,
    input logic         partial
);

`include "mz_defs.vh"

  // FIELDS AT START
  int unsigned bg;
  int unsigned zc;
  int unsigned c;
  int unsigned k;
  int unsigned kp;
  int unsigned tbs;
  int unsigned ncb;
  int unsigned ea_count;
  int unsigned ea;
  int unsigned eb;
  int unsigned qm;
  bit          decode;
  bit          harq_en;
  bit          harq_keep;
  bit          cbg_en;
  int unsigned cbg_max;
  bit [7:0]    cbgti;

  always_ff @(posedge clk) begin
    if (start) begin
      bg        <= desc[MZ_D_BG];
      zc        <= desc[MZ_D_ZC+:9];
      c         <= desc[MZ_D_C+:8];
      k         <= desc[MZ_D_K+:16];
      kp        <= desc[MZ_D_KP+:16];
      tbs       <= desc[MZ_D_TBS+:24];
      ncb       <= desc[MZ_D_NCB+:16];
      ea_count  <= desc[MZ_D_EA_COUNT+:8];
      ea        <= desc[MZ_D_EA+:16];
      eb        <= desc[MZ_D_EB+:16];
      qm        <= desc[MZ_D_QM+:4];
      decode    <= desc[MZ_D_OP+:2] == MZ_OP_DECODE;
      harq_en   <= desc[MZ_D_HARQ_EN];
      harq_keep <= desc[MZ_D_HARQ_KEEP];
      cbg_en    <= desc[MZ_D_CBG_EN];
      cbg_max   <= desc[MZ_D_CBG_MAX+:4];
      cbgti     <= desc[MZ_D_CBGTI+:8];
    end
  end

  // EXPECTED RESULTS
  function automatic bit e_wrong(int unsigned e, int unsigned modulation);
    return modulation == 0 || e < modulation || e > MZ_MAX_E || e % modulation != 0;
  endfunction

  wire          qm_valid = qm inside {1, 2, 4, 6, 8};
  // Segmentation: C blocks of K' - L bits hold the TBS bits and the L_TB bits of the transport-block
  // CRC, which lie in the last block alone
  int           segment_bits;
  int           tb_crc_bits;
  bit           tb_wrong;

  always_comb begin
    segment_bits = int'(kp) - ((c > 1) ? 24 : 0);
    tb_crc_bits  = (tbs > 3824) ? 24 : 16;
    tb_wrong     = c == 0 || tbs == 0 || tbs % 8 != 0 || segment_bits < 0 || segment_bits % 8 != 0 ||
        c * segment_bits != int'(tbs) + tb_crc_bits || (c > 1 && segment_bits < tb_crc_bits);
  end
  wire          k_right = k == (bg ? 10 : 22) * zc;  // BG set is BG2
  wire          ncb_wrong = ncb + 2 * zc < k || ncb > (bg ? 50 : 66) * zc ||
      (kp <= 2 * zc && ncb + 2 * zc == k);
  // Groups as in TS 38.214, with division: M groups, the first C mod M of them one block longer
  wire          cbg_max_valid = cbg_max inside {2, 4, 6, 8};
  wire [31:0]   groups = (cbg_max < c) ? cbg_max : c;
  wire          groups_known = cbg_en && cbg_max_valid && c >= 1;
  wire          mask_valid = groups_known && cbgti != 8'd0 && (cbgti >> groups) == 8'd0;

  function automatic int unsigned scheduled(int unsigned blocks, int unsigned count,
                                            logic [7:0] carried);
    int unsigned total = 0;
    for (int group = 0; group < count; group++) begin
      if (carried[group]) begin
        total += blocks / count + ((group < blocks % count) ? 1 : 0);
      end
    end
    return total;
  endfunction

  wire [31:0]   sched_expected = !cbg_en ? c : scheduled(c, groups, cbgti);
  wire [15:0]   below_groups = (16'd1 << groups) - 16'd1;
  wire          partial_expected = mask_valid && ((cbgti & below_groups[7:0]) != below_groups[7:0]);
  wire          e_fields_wrong = e_wrong(ea, qm) || e_wrong(eb, qm) || ea_count > sched_expected;

  // RESULTS
  // Code 10 is checked where K is right and code 6 where QM is valid, because the rules of the
  // interface give no result for the others.
  a_k_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fail[3] == !k_right)
  else mz_check_pkg::fail($sformatf("jfe_check: code 3 is %0b for K %0d, Zc %0d, BG code %0d",
                                    fail[3], k, zc, bg));

  a_e_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && qm_valid && (!cbg_en || mask_valid) |-> fail[6] == e_fields_wrong)
  else mz_check_pkg::fail($sformatf("jfe_check: code 6 is %0b for EA %0d, EB %0d, QM %0d, EA_COUNT %0d, C %0d",
                                    fail[6], ea, eb, qm, ea_count, c));

  a_tb_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fail[5] == tb_wrong)
  else mz_check_pkg::fail($sformatf("jfe_check: code 5 is %0b for C %0d, KP %0d, TBS %0d",
                                    fail[5], c, kp, tbs));

  c_crc_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && c > 1 && segment_bits >= 0 && c * segment_bits == int'(tbs) + tb_crc_bits &&
      segment_bits < tb_crc_bits);

  a_ncb_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done && k_right |-> fail[10] == ncb_wrong)
  else mz_check_pkg::fail($sformatf("jfe_check: code 10 is %0b for NCB %0d, K %0d, Zc %0d, BG code %0d",
                                    fail[10], ncb, k, zc, bg));

  a_keep_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> fail[12] == (decode && harq_keep && !harq_en))
  else mz_check_pkg::fail($sformatf("jfe_check: code 12 is %0b for decode %0b, HARQ_EN %0b, HARQ_KEEP %0b",
                                    fail[12], decode, harq_en, harq_keep));

  // CBG CHECKS
  // Codes 15 and 16 and C' are checked where the rules give M and the mask, as above.
  a_cbg_max_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fail[13] == (cbg_en && !cbg_max_valid))
  else mz_check_pkg::fail($sformatf("jfe_check: code 13 is %0b for CBG_EN %0b, CBG_MAX %0d",
                                    fail[13], cbg_en, cbg_max));

  a_cbgti_empty_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fail[14] == (cbg_en && cbgti == 8'd0))
  else mz_check_pkg::fail($sformatf("jfe_check: code 14 is %0b for CBG_EN %0b, CBGTI %02h",
                                    fail[14], cbg_en, cbgti));

  a_cbgti_range_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && groups_known |-> fail[15] == ((cbgti >> groups) != 8'd0))
  else mz_check_pkg::fail($sformatf("jfe_check: code 15 is %0b for C %0d, CBG_MAX %0d, CBGTI %02h",
                                    fail[15], c, cbg_max, cbgti));

  a_ea_count_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && mask_valid |-> fail[16] == (ea_count > sched_expected))
  else mz_check_pkg::fail($sformatf("jfe_check: code 16 is %0b for EA_COUNT %0d, C' %0d",
                                    fail[16], ea_count, sched_expected));

  a_no_cbg_codes :
  assert property (@(posedge clk) disable iff (!rst_n) done && !cbg_en |-> fail[16:13] == 4'd0)
  else mz_check_pkg::fail("jfe_check: a CBG code without CBG_EN");

  a_sched_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (!cbg_en || mask_valid) |-> sched == sched_expected[7:0])
  else mz_check_pkg::fail($sformatf("jfe_check: C' is %0d for C %0d, CBG_MAX %0d, CBGTI %02h, expected %0d",
                                    sched, c, cbg_max, cbgti, sched_expected));

  a_partial_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (!cbg_en || mask_valid) |-> partial == partial_expected)
  else mz_check_pkg::fail($sformatf("jfe_check: partial mask is %0b for C %0d, CBG_MAX %0d, CBGTI %02h",
                                    partial, c, cbg_max, cbgti));

  // One cover point for each CBG code as the first failing check
  wire earlier_pass = fail[5:1] == 5'd0;

  c_code_13 : cover property (@(posedge clk) disable iff (!rst_n) done && earlier_pass && fail[13]);

  c_code_14 :
  cover property (@(posedge clk) disable iff (!rst_n) done && earlier_pass && !fail[13] && fail[14]);

  c_code_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && earlier_pass && fail[15:13] == 3'b100);

  c_code_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && earlier_pass && fail[16:13] == 4'b1000);

  c_keep_without_harq :
  cover property (@(posedge clk) disable iff (!rst_n) done && decode && harq_keep && !harq_en);

  c_ncb_above_n :
  cover property (@(posedge clk) disable iff (!rst_n) done && k_right && ncb > (bg ? 50 : 66) * zc);

endmodule

bind mz_jfe_check mz_jfe_check_checker u_check_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (mz_jfe_check_start_i),
    .desc   (mz_jfe_check_desc_i),
    .done   (mz_jfe_check_done_o),
    .fail   (mz_jfe_check_fail_o),
    .sched  (mz_jfe_check_sched_o),
    .partial(mz_jfe_check_partial_o)
);
