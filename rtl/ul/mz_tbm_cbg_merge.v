// Merge of the carried and stored code-block groups of a job at completion.
module mz_tbm_cbg_merge #(
    parameter GROUPS = 8,  // MZ_CBG_GROUPS, never overridden
    parameter GROUP_W = 32  // MZ_X_GROUP_W, never overridden
) (
    // JOB
    input  wire [               3:0] mz_tbm_cbg_merge_m_i,
    input  wire [        GROUPS-1:0] mz_tbm_cbg_merge_carried_i,
    input  wire [        GROUPS*8-1:0] mz_tbm_cbg_merge_ends_i,  // one past the last block of each group
    input  wire                      mz_tbm_cbg_merge_aborted_i,

    // TABLE ROW
    input  wire [GROUPS*GROUP_W-1:0] mz_tbm_cbg_merge_row_i,
    input  wire [        GROUPS-1:0] mz_tbm_cbg_merge_touched_i,  // carried lanes written by this job
    input  wire                      mz_tbm_cbg_merge_stored_i,  // the context was stored in the row

    // SOURCES
    output wire [        GROUPS-1:0] mz_tbm_cbg_merge_from_table_o,
    output wire [        GROUPS-1:0] mz_tbm_cbg_merge_from_context_o,

    // RESULT
    output reg  [GROUPS*GROUP_W-1:0] mz_tbm_cbg_merge_groups_o,
    output reg  [GROUPS*GROUP_W-1:0] mz_tbm_cbg_merge_kept_o,  // groups for the context to write
    output reg  [              23:0] mz_tbm_cbg_merge_remainder_o,
    output reg  [               7:0] mz_tbm_cbg_merge_passed_o,
    output reg  [        GROUPS-1:0] mz_tbm_cbg_merge_ack_o,
    output wire                      mz_tbm_cbg_merge_all_o
);

`include "mz_defs.vh"

  // GROUPS BELOW M
  reg [GROUPS-1:0] below;

  integer group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      below[group] = (group < mz_tbm_cbg_merge_m_i);
    end
  end

  assign mz_tbm_cbg_merge_from_table_o   = below & mz_tbm_cbg_merge_carried_i;
  assign mz_tbm_cbg_merge_from_context_o = below & ~mz_tbm_cbg_merge_carried_i;

  // SELECT AND SUM
  reg [GROUP_W-1:0] lane;
  reg [        7:0] start;
  reg [        7:0] size;

  always @(*) begin
    mz_tbm_cbg_merge_groups_o    = {(GROUPS * GROUP_W) {1'b0}};
    mz_tbm_cbg_merge_kept_o      = {(GROUPS * GROUP_W) {1'b0}};
    mz_tbm_cbg_merge_remainder_o = 24'd0;
    mz_tbm_cbg_merge_passed_o    = 8'd0;
    mz_tbm_cbg_merge_ack_o       = {GROUPS{1'b0}};
    start                        = 8'd0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      lane = mz_tbm_cbg_merge_row_i[group*GROUP_W+:GROUP_W];
      if (mz_tbm_cbg_merge_from_table_o[group] && !mz_tbm_cbg_merge_touched_i[group]) begin
        lane = {GROUP_W{1'b0}};
      end
      if (mz_tbm_cbg_merge_from_context_o[group] && !mz_tbm_cbg_merge_stored_i) begin
        lane = {GROUP_W{1'b0}};
      end
      if (!below[group]) begin
        lane = {GROUP_W{1'b0}};
      end
      size = mz_tbm_cbg_merge_ends_i[group*8+:8] - start;
      start = mz_tbm_cbg_merge_ends_i[group*8+:8];

      mz_tbm_cbg_merge_groups_o[group*GROUP_W+:GROUP_W] = lane;
      if (!(mz_tbm_cbg_merge_aborted_i && mz_tbm_cbg_merge_from_table_o[group])) begin
        mz_tbm_cbg_merge_kept_o[group*GROUP_W+:GROUP_W] = lane;
      end
      mz_tbm_cbg_merge_remainder_o = mz_tbm_cbg_merge_remainder_o ^ lane[MZ_X_TERM+:24];
      mz_tbm_cbg_merge_passed_o = mz_tbm_cbg_merge_passed_o + lane[MZ_X_PASSED+:8];
      mz_tbm_cbg_merge_ack_o[group] = below[group] && (lane[MZ_X_PASSED+:8] == size);
    end
  end

  assign mz_tbm_cbg_merge_all_o = (mz_tbm_cbg_merge_ack_o == below);

endmodule
