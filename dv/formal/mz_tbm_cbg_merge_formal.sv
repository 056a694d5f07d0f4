// Formal harness of mz_tbm_cbg_merge: one source per group and the counts behind CB_PASSED and CBG_ACK.
module mz_tbm_cbg_merge_formal (
    input wire [  3:0] m,
    input wire [  7:0] carried,
    input wire [ 63:0] ends,
    input wire         aborted,
    input wire [255:0] row,
    input wire [  7:0] touched,
    input wire         stored
);

  wire [  7:0] from_table;
  wire [  7:0] from_context;
  wire [255:0] groups;
  wire [255:0] kept;
  wire [ 23:0] remainder;
  wire [  7:0] passed;
  wire [  7:0] ack;
  wire         all;

  mz_tbm_cbg_merge u_dut (
      .mz_tbm_cbg_merge_m_i           (m),
      .mz_tbm_cbg_merge_carried_i     (carried),
      .mz_tbm_cbg_merge_ends_i        (ends),
      .mz_tbm_cbg_merge_aborted_i     (aborted),
      .mz_tbm_cbg_merge_row_i         (row),
      .mz_tbm_cbg_merge_touched_i     (touched),
      .mz_tbm_cbg_merge_stored_i      (stored),
      .mz_tbm_cbg_merge_from_table_o  (from_table),
      .mz_tbm_cbg_merge_from_context_o(from_context),
      .mz_tbm_cbg_merge_groups_o      (groups),
      .mz_tbm_cbg_merge_kept_o        (kept),
      .mz_tbm_cbg_merge_remainder_o   (remainder),
      .mz_tbm_cbg_merge_passed_o      (passed),
      .mz_tbm_cbg_merge_ack_o         (ack),
      .mz_tbm_cbg_merge_all_o         (all)
  );

  // ENVIRONMENT
  // JFE passes only N of 2 to 8, so M = min(N, C) lies in 1 to 8.
  always @(*) begin
    assume (m >= 4'd1 && m <= 4'd8);
  end

  // EXPECTED GROUPS
  // A carried group comes from the table, and only once this job wrote it. A group not carried
  // comes from the context, and only when the context was stored.
  wire [255:0] expected;
  wire [  7:0] expected_count[0:7];
  wire [  7:0] size[0:7];

  genvar group;

  generate
    for (group = 0; group < 8; group = group + 1) begin : g_group
      wire below = (group < m);
      wire use_row = below && (carried[group] ? touched[group] : stored);

      assign expected[group*32+:32] = use_row ? row[group*32+:32] : 32'd0;
      assign expected_count[group] = expected[group*32+24+:8];
      if (group == 0) begin : g_first
        assign size[group] = ends[7:0];
      end else begin : g_next
        assign size[group] = ends[group*8+:8] - ends[(group-1)*8+:8];
      end

      always @(*) begin
        // SOURCES
        assert (!(from_table[group] && from_context[group]));
        assert ((from_table[group] || from_context[group]) == below);
        assert (from_table[group] == (below && carried[group]));

        // GROUP VALUES
        assert (groups[group*32+:32] == expected[group*32+:32]);
        if (!below) begin
          assert (groups[group*32+:32] == 32'd0);
        end
        if (aborted && carried[group]) begin
          assert (kept[group*32+:32] == 32'd0);
        end else begin
          assert (kept[group*32+:32] == expected[group*32+:32]);
        end

        // ACKNOWLEDGEMENT
        assert (ack[group] == (below && (expected_count[group] == size[group])));
      end
    end
  endgenerate

  // TOTALS
  wire [7:0] expected_passed = expected_count[0] + expected_count[1] + expected_count[2] +
      expected_count[3] + expected_count[4] + expected_count[5] + expected_count[6] +
      expected_count[7];
  wire [23:0] expected_remainder = expected[23:0] ^ expected[55:32] ^ expected[87:64] ^
      expected[119:96] ^ expected[151:128] ^ expected[183:160] ^ expected[215:192] ^
      expected[247:224];
  wire [7:0] below_mask = (9'd1 << m) - 9'd1;

  always @(*) begin
    assert (passed == expected_passed);
    assert (remainder == expected_remainder);
    assert (all == (ack == below_mask));
  end

endmodule
