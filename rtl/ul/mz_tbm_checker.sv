// Handshake, bookkeeping and completion assertions for mz_tbm.
module mz_tbm_checker #(
    parameter int NUM_SLOTS = 32,
    parameter int CBP_W = 464
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_valid,
    input logic [          5:0] job_id,
    input logic [          7:0] job_err,
    input logic [        511:0] job_desc,
    input logic                 cbq_valid,
    input logic                 cbq_ready,
    input logic [          5:0] cbq_job,
    input logic [          7:0] cbq_cb,
    input logic                 cbp_valid,
    input logic                 cbp_ready,
    input logic [    CBP_W-1:0] cbp_prm,
    input logic                 wb_valid,
    input logic [          5:0] wb_job,
    input logic                 drop_valid,
    input logic [          5:0] drop_job,
    input logic                 cbw_valid,
    input logic                 cbw_ready,
    input logic [          5:0] cbw_job,
    input logic [          7:0] cbw_cb,
    input logic [         23:0] cbw_tbcrc,
    input logic                 done_valid,
    input logic                 done_ready,
    input logic [          5:0] done_job,
    input logic [        511:0] done_rec,
    input logic [NUM_SLOTS-1:0] slot_valid,
    input logic [NUM_SLOTS-1:0] select_onehot,
    input logic                 k0_done,
    input logic [         15:0] k0_value,
    input logic [          5:0] k0_job,
    input logic [          5:0] slot_bits  // job id bits kept in a slot index
);

  `include "mz_defs.vh"

  function automatic int index_of(logic [5:0] job);
    return (int'(job[5:3]) * (NUM_SLOTS / 8)) + int'(job[2:0]);
  endfunction

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cbq_ready && !cbp_valid && !cbw_ready && !done_valid)
  else mz_check_pkg::fail("tbm: a_quiet_in_reset");

  // HANDSHAKES
  a_cbp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid && !cbp_ready |=> cbp_valid && $stable(cbp_prm))
  else mz_check_pkg::fail("tbm: a_cbp_held");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable({done_job, done_rec}))
  else mz_check_pkg::fail("tbm: a_done_held");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({cbq_ready, cbp_valid, cbw_ready, done_valid}))
  else mz_check_pkg::fail("tbm: a_known");

  // EVENTS NAME LIVE JOBS
  a_new_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_err == 8'd0 |-> !slot_valid[index_of(job_id)])
  else mz_check_pkg::fail("tbm: a_new_job_free");

  a_cbq_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbq_valid && cbq_ready |-> slot_valid[index_of(cbq_job)])
  else mz_check_pkg::fail("tbm: a_cbq_live");

  a_wb_live :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> slot_valid[index_of(wb_job)])
  else mz_check_pkg::fail("tbm: a_wb_live");

  a_drop_live :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> slot_valid[index_of(drop_job)])
  else mz_check_pkg::fail("tbm: a_drop_live");

  a_cbw_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbw_valid && cbw_ready |-> slot_valid[index_of(cbw_job)])
  else mz_check_pkg::fail("tbm: a_cbw_live");

  a_job_id_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> (job_id[2:0] & ~slot_bits[2:0]) == 3'd0)
  else mz_check_pkg::fail("tbm: a_job_id_in_table");

  // PARAMETERS
  a_cbp_block_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid |-> cbp_prm[MZ_P_CB+:8] < cbp_prm[MZ_P_C+:8] &&
      cbp_prm[MZ_P_LAST_CB] == (cbp_prm[MZ_P_CB+:8] == cbp_prm[MZ_P_C+:8] - 8'd1))
  else mz_check_pkg::fail("tbm: a_cbp_block_in_job");

  a_cbp_k0_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid |-> cbp_prm[MZ_P_K0+:16] < cbp_prm[MZ_P_NCB+:16])
  else mz_check_pkg::fail("tbm: a_cbp_k0_in_buffer");

  a_cbp_harq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid |-> cbp_prm[MZ_P_HARQ_ADDR+:6] == 6'd0 && cbp_prm[MZ_P_CBS_ADDR+:4] == 4'd0)
  else mz_check_pkg::fail("tbm: a_cbp_harq_aligned");

  a_cbp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid |-> cbp_prm[MZ_P_PAYLOAD_BITS+:16] <= cbp_prm[MZ_P_SEG_BITS+:16] &&
      cbp_prm[MZ_P_SEG_BITS+:16] <= cbp_prm[MZ_P_KP+:16])
  else mz_check_pkg::fail("tbm: a_cbp_payload");

  // SOFT OUTPUT FIELDS
  // The soft-output address of block r is summed here block by block from the descriptor.
  logic [511:0] desc_of_slot[NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (job_valid) begin
      desc_of_slot[index_of(job_id)] <= job_desc;
    end
  end

  function automatic logic [63:0] soft_address(logic [511:0] desc, int unsigned block);
    logic [63:0] address = desc[MZ_D_IN_ADDR+:64];
    for (int unsigned earlier = 0; earlier < block; earlier++) begin
      address += (earlier < desc[MZ_D_EA_COUNT+:8]) ? desc[MZ_D_EA+:16] : desc[MZ_D_EB+:16];
    end
    return address;
  endfunction

  logic [511:0] cbp_desc;
  assign cbp_desc = desc_of_slot[index_of(cbp_prm[MZ_P_JOB+:6])];

  a_cbp_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbp_valid |-> cbp_prm[MZ_P_SOFT_EN] == cbp_desc[MZ_D_SOFT_EN] &&
      cbp_prm[MZ_P_HARQ_KEEP] == cbp_desc[MZ_D_HARQ_KEEP] &&
      cbp_prm[MZ_P_SOFT_ADDR+:64] == soft_address(cbp_desc, cbp_prm[MZ_P_CB+:8]))
  else mz_check_pkg::fail($sformatf("tbm: a_cbp_soft, block %0d address %h",
                                    cbp_prm[MZ_P_CB+:8], cbp_prm[MZ_P_SOFT_ADDR+:64]));

  a_cbw_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbw_valid |-> cbw_cb != 8'hFF && !$isunknown(cbw_tbcrc))
  else mz_check_pkg::fail("tbm: a_cbw_known");

  // COMPLETION
  a_one_done_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select_onehot))
  else mz_check_pkg::fail("tbm: a_one_done_selected");

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_rec[7:0] inside {MZ_ST_OK, MZ_ST_DECODE_FAIL, MZ_ST_ABORTED, MZ_ST_WRITE_ERR})
  else mz_check_pkg::fail("tbm: a_done_status");

  a_done_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_rec[511:160] == '0 && done_rec[63:8] == '0)
  else mz_check_pkg::fail("tbm: a_done_reserved_zero");

  a_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_rec[7:0] != MZ_ST_ABORTED |->
      done_rec[MZ_C_CB_PASSED+:8] <= done_rec[MZ_C_NUM_CB+:8] && done_rec[MZ_C_NUM_CB+:8] != 8'd0)
  else mz_check_pkg::fail("tbm: a_done_counts");

  a_done_ok_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_rec[7:0] == MZ_ST_OK |->
      done_rec[MZ_C_TB_CRC_OK] && done_rec[MZ_C_CB_PASSED+:8] == done_rec[MZ_C_NUM_CB+:8])
  else mz_check_pkg::fail("tbm: a_done_ok_rule");

  a_k0_known :
  assert property (@(posedge clk) disable iff (!rst_n) k0_done |-> !$isunknown({k0_value, k0_job}))
  else mz_check_pkg::fail("tbm: a_k0_known");

  // COVER
  c_two_jobs_ready :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) >= 2 && done_valid);

  c_cbw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cbw_valid && !cbw_ready);

endmodule

bind mz_tbm mz_tbm_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .CBP_W    (CBP_W)
) u_tbm_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (mz_tbm_job_valid_i),
    .job_id       (mz_tbm_job_id_i),
    .job_err      (mz_tbm_job_err_i),
    .job_desc     (mz_tbm_job_desc_i),
    .cbq_valid    (mz_tbm_cbq_valid_i),
    .cbq_ready    (mz_tbm_cbq_ready_o),
    .cbq_job      (mz_tbm_cbq_job_i),
    .cbq_cb       (mz_tbm_cbq_cb_i),
    .cbp_valid    (mz_tbm_cbp_valid_o),
    .cbp_ready    (mz_tbm_cbp_ready_i),
    .cbp_prm      (mz_tbm_cbp_prm_o),
    .wb_valid     (mz_tbm_wb_valid_i),
    .wb_job       (mz_tbm_wb_job_i),
    .drop_valid   (mz_tbm_drop_valid_i),
    .drop_job     (mz_tbm_drop_job_i),
    .cbw_valid    (mz_tbm_cbw_valid_i),
    .cbw_ready    (mz_tbm_cbw_ready_o),
    .cbw_job      (mz_tbm_cbw_job_i),
    .cbw_cb       (mz_tbm_cbw_cb_i),
    .cbw_tbcrc    (mz_tbm_cbw_tbcrc_i),
    .done_valid   (mz_tbm_done_valid_o),
    .done_ready   (mz_tbm_done_ready_i),
    .done_job     (mz_tbm_done_job_o),
    .done_rec     (mz_tbm_done_rec_o),
    .slot_valid   (slot_valid),
    .select_onehot(select_onehot),
    .k0_done      (k0_done),
    .k0_value     (k0_done_value),
    .k0_job       (k0_done_job),
    .slot_bits    ((6'd1 << SLOT_W) - 6'd1)
);
