// Descriptor check results of mz_jfe_check against the rules of the interface, worked out again.
module mz_jfe_check_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic [511:0] desc,
    input logic         done,
    input logic [ 12:1] fail
);

`include "mz_defs.vh"

  // FIELDS AT START
  int unsigned bg;
  int unsigned zc;
  int unsigned c;
  int unsigned k;
  int unsigned ncb;
  int unsigned ea_count;
  int unsigned ea;
  int unsigned eb;
  int unsigned qm;
  bit          decode;
  bit          harq_en;
  bit          harq_keep;

  always_ff @(posedge clk) begin
    if (start) begin
      bg        <= desc[MZ_D_BG];
      zc        <= desc[MZ_D_ZC+:9];
      c         <= desc[MZ_D_C+:8];
      k         <= desc[MZ_D_K+:16];
      ncb       <= desc[MZ_D_NCB+:16];
      ea_count  <= desc[MZ_D_EA_COUNT+:8];
      ea        <= desc[MZ_D_EA+:16];
      eb        <= desc[MZ_D_EB+:16];
      qm        <= desc[MZ_D_QM+:4];
      decode    <= desc[MZ_D_OP+:2] == MZ_OP_DECODE;
      harq_en   <= desc[MZ_D_HARQ_EN];
      harq_keep <= desc[MZ_D_HARQ_KEEP];
    end
  end

  // EXPECTED RESULTS
  function automatic bit e_wrong(int unsigned e, int unsigned modulation);
    return modulation == 0 || e < modulation || e > MZ_MAX_E || e % modulation != 0;
  endfunction

  wire          qm_valid = qm inside {1, 2, 4, 6, 8};
  wire          k_right = k == (bg ? 10 : 22) * zc;  // BG set is BG2
  wire          ncb_wrong = ncb + 2 * zc < k || ncb > (bg ? 50 : 66) * zc;
  wire          e_fields_wrong = e_wrong(ea, qm) || e_wrong(eb, qm) || ea_count > c;

  // RESULTS
  // Code 10 is checked where K is right and code 6 where QM is valid, because the rules of the
  // interface give no result for the others.
  a_k_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fail[3] == !k_right)
  else mz_check_pkg::fail($sformatf("jfe_check: code 3 is %0b for K %0d, Zc %0d, BG code %0d",
                                    fail[3], k, zc, bg));

  a_e_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done && qm_valid |-> fail[6] == e_fields_wrong)
  else mz_check_pkg::fail($sformatf("jfe_check: code 6 is %0b for EA %0d, EB %0d, QM %0d, EA_COUNT %0d, C %0d",
                                    fail[6], ea, eb, qm, ea_count, c));

  a_ncb_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done && k_right |-> fail[10] == ncb_wrong)
  else mz_check_pkg::fail($sformatf("jfe_check: code 10 is %0b for NCB %0d, K %0d, Zc %0d, BG code %0d",
                                    fail[10], ncb, k, zc, bg));

  a_keep_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> fail[12] == (decode && harq_keep && !harq_en))
  else mz_check_pkg::fail($sformatf("jfe_check: code 12 is %0b for decode %0b, HARQ_EN %0b, HARQ_KEEP %0b",
                                    fail[12], decode, harq_en, harq_keep));

  c_keep_without_harq :
  cover property (@(posedge clk) disable iff (!rst_n) done && decode && harq_keep && !harq_en);

  c_ncb_above_n :
  cover property (@(posedge clk) disable iff (!rst_n) done && k_right && ncb > (bg ? 50 : 66) * zc);

endmodule

bind mz_jfe_check mz_jfe_check_checker u_check_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .start(mz_jfe_check_start_i),
    .desc (mz_jfe_check_desc_i),
    .done (mz_jfe_check_done_o),
    .fail (mz_jfe_check_fail_o)
);
