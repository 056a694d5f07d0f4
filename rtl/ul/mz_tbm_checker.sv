// Handshake, bookkeeping and completion assertions for mz_tbm.
module mz_tbm_checker #(
    parameter int NUM_SLOTS = 32,
    parameter int CBP_W = 464,
    parameter int X_USED = 320,
    parameter int XW_W = 393
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 mz_tbm_job_valid_i,
    input logic [          5:0] mz_tbm_job_id_i,
    input logic [          7:0] mz_tbm_job_err_i,
    input logic [        511:0] mz_tbm_job_desc_i,
    input logic [          7:0] mz_tbm_job_sched_i,
    input logic                 mz_tbm_ctx_valid_i,
    input logic [          5:0] mz_tbm_ctx_job_i,
    input logic                 mz_tbm_ctx_err_i,
    input logic [   X_USED-1:0] mz_tbm_ctx_rec_i,
    input logic                 cbg_ctx_room,
    input logic                 mz_tbm_cbq_valid_i,
    input logic                 mz_tbm_cbq_ready_o,
    input logic [          5:0] mz_tbm_cbq_job_i,
    input logic [          7:0] mz_tbm_cbq_cb_i,
    input logic                 mz_tbm_cbp_valid_o,
    input logic                 mz_tbm_cbp_ready_i,
    input logic [    CBP_W-1:0] mz_tbm_cbp_prm_o,
    input logic                 mz_tbm_wb_valid_i,
    input logic [          5:0] mz_tbm_wb_job_i,
    input logic                 mz_tbm_drop_valid_i,
    input logic [          5:0] mz_tbm_drop_job_i,
    input logic                 mz_tbm_cbw_valid_i,
    input logic                 mz_tbm_cbw_ready_o,
    input logic [          5:0] mz_tbm_cbw_job_i,
    input logic [          7:0] mz_tbm_cbw_cb_i,
    input logic                 mz_tbm_cbw_pass_i,
    input logic                 mz_tbm_cbw_aborted_i,
    input logic [         23:0] mz_tbm_cbw_tbcrc_i,
    input logic                 mz_tbm_done_valid_o,
    input logic                 mz_tbm_done_ready_i,
    input logic [          5:0] mz_tbm_done_job_o,
    input logic [        511:0] mz_tbm_done_rec_o,
    input logic [     XW_W-1:0] mz_tbm_done_ctx_o,
    input logic [NUM_SLOTS-1:0] slot_valid,
    input logic [NUM_SLOTS-1:0] select_onehot,
    input logic [NUM_SLOTS-1:0] slot_cbg,
    input logic [NUM_SLOTS-1:0] slot_ended,
    input logic [NUM_SLOTS-1:0] slot_ctx_wait,
    input logic [NUM_SLOTS-1:0] slot_finish,
    input logic                 cbg_op1_valid,
    input logic [          1:0] cbg_op1_kind,
    input logic [          5:0] cbg_op1_index,
    input logic [          2:0] cbg_term_group,
    input logic [          7:0] cbg_op2_we,
    input logic [          5:0] cbg_op2_index,
    input logic                 term_valid,
    input logic                 k0_done,
    input logic [         15:0] k0_done_value,
    input logic [          5:0] k0_done_job,
    input logic [          5:0] slot_bits              // job id bits kept in a slot index
);

  `include "mz_defs.vh"

  function automatic int index_of(logic [5:0] job);
    return (int'(job[5:3]) * (NUM_SLOTS / 8)) + int'(job[2:0]);
  endfunction

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mz_tbm_cbq_ready_o && !mz_tbm_cbp_valid_o && !mz_tbm_cbw_ready_o && !mz_tbm_done_valid_o)
  else mz_check_pkg::fail("tbm: a_quiet_in_reset");

  // HANDSHAKES
  a_cbp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o && !mz_tbm_cbp_ready_i |=> mz_tbm_cbp_valid_o && $stable(
      mz_tbm_cbp_prm_o
  ))
  else mz_check_pkg::fail("tbm: a_cbp_held");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && !mz_tbm_done_ready_i |=> mz_tbm_done_valid_o && $stable(
      {mz_tbm_done_job_o, mz_tbm_done_rec_o, mz_tbm_done_ctx_o}
  ))
  else mz_check_pkg::fail("tbm: a_done_held");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mz_tbm_cbq_ready_o, mz_tbm_cbp_valid_o, mz_tbm_cbw_ready_o, mz_tbm_done_valid_o}
  ))
  else mz_check_pkg::fail("tbm: a_known");

  // EVENTS NAME LIVE JOBS
  a_new_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_job_valid_i && mz_tbm_job_err_i == 8'd0 |-> !slot_valid[index_of(
      mz_tbm_job_id_i
  )])
  else mz_check_pkg::fail("tbm: a_new_job_free");

  // TBM sees a request a cycle late, so no job may finish in the first cycle of its request.
  a_cbq_not_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbq_valid_i |-> !slot_finish[index_of(mz_tbm_cbq_job_i)])
  else mz_check_pkg::fail("tbm: a_cbq_not_finished");

  a_cbq_live :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_cbq_valid_i && mz_tbm_cbq_ready_o |-> slot_valid[index_of(
      mz_tbm_cbq_job_i
  )])
  else mz_check_pkg::fail("tbm: a_cbq_live");

  a_wb_live :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_wb_valid_i |-> slot_valid[index_of(mz_tbm_wb_job_i)])
  else mz_check_pkg::fail("tbm: a_wb_live");

  a_drop_live :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_drop_valid_i |-> slot_valid[index_of(mz_tbm_drop_job_i)])
  else mz_check_pkg::fail("tbm: a_drop_live");

  a_cbw_live :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_cbw_valid_i && mz_tbm_cbw_ready_o |-> slot_valid[index_of(
      mz_tbm_cbw_job_i
  )])
  else mz_check_pkg::fail("tbm: a_cbw_live");

  a_job_id_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_job_valid_i |-> (mz_tbm_job_id_i[2:0] & ~slot_bits[2:0]) == 3'd0)
  else mz_check_pkg::fail("tbm: a_job_id_in_table");

  // PARAMETERS
  a_cbp_block_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_CB+:8] < mz_tbm_cbp_prm_o[MZ_P_C+:8] &&
      mz_tbm_cbp_prm_o[MZ_P_LAST_CB] == (mz_tbm_cbp_prm_o[MZ_P_CB+:8] == mz_tbm_cbp_prm_o[MZ_P_C+:8] - 8'd1))
  else mz_check_pkg::fail("tbm: a_cbp_block_in_job");

  a_cbp_k0_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_K0+:16] < mz_tbm_cbp_prm_o[MZ_P_NCB+:16])
  else mz_check_pkg::fail("tbm: a_cbp_k0_in_buffer");

  a_cbp_harq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_HARQ_ADDR+:6] == 6'd0 && mz_tbm_cbp_prm_o[MZ_P_CBS_ADDR+:4] == 4'd0)
  else mz_check_pkg::fail("tbm: a_cbp_harq_aligned");

  a_cbp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_PAYLOAD_BITS+:16] <= mz_tbm_cbp_prm_o[MZ_P_SEG_BITS+:16] &&
      mz_tbm_cbp_prm_o[MZ_P_SEG_BITS+:16] <= mz_tbm_cbp_prm_o[MZ_P_KP+:16])
  else mz_check_pkg::fail("tbm: a_cbp_payload");

  // SOFT OUTPUT FIELDS
  // The soft-output address of block r is summed here block by block from the descriptor.
  logic [511:0] desc_of_slot[NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (mz_tbm_job_valid_i) begin
      desc_of_slot[index_of(mz_tbm_job_id_i)] <= mz_tbm_job_desc_i;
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
  assign cbp_desc = desc_of_slot[index_of(mz_tbm_cbp_prm_o[MZ_P_JOB+:6])];

  // Answers come in request order, so the oldest request names the scheduled index j.
  logic [13:0] asked[$];
  logic [ 7:0] asked_j;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked.delete();
    end else begin
      if (mz_tbm_cbp_valid_o && mz_tbm_cbp_ready_i && asked.size() != 0) begin
        void'(asked.pop_front());
      end
      if (mz_tbm_cbq_valid_i && mz_tbm_cbq_ready_o) begin
        asked.push_back({mz_tbm_cbq_job_i, mz_tbm_cbq_cb_i});
      end
    end
  end

  always_comb begin
    asked_j = (asked.size() != 0) ? asked[0][7:0] : 8'd0;
  end

  a_cbp_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> asked.size() != 0 && asked[0][13:8] == mz_tbm_cbp_prm_o[MZ_P_JOB+:6])
  else mz_check_pkg::fail("tbm: a_cbp_asked");

  a_cbp_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_SOFT_EN] == cbp_desc[MZ_D_SOFT_EN] &&
      mz_tbm_cbp_prm_o[MZ_P_HARQ_KEEP] == cbp_desc[MZ_D_HARQ_KEEP] &&
      mz_tbm_cbp_prm_o[MZ_P_SOFT_ADDR+:64] == soft_address(cbp_desc, asked_j))
  else mz_check_pkg::fail($sformatf("tbm: a_cbp_soft, index %0d address %h",
    asked_j,
    mz_tbm_cbp_prm_o[MZ_P_SOFT_ADDR+:64]
    ));

  // CODE-BLOCK GROUPS
  // The grouping is worked out here with divisions, as written in the specification.
  function automatic int unsigned groups_of(logic [511:0] desc);
    int unsigned c = desc[MZ_D_C+:8];
    int unsigned n = desc[MZ_D_CBG_MAX+:4];
    return (c < n) ? c : n;
  endfunction

  function automatic int unsigned group_start(logic [511:0] desc, int unsigned group);
    int unsigned c = desc[MZ_D_C+:8];
    int unsigned m = groups_of(desc);
    int unsigned k1 = (c + m - 1) / m;
    int unsigned k2 = c / m;
    int unsigned m1 = c % m;
    if (group >= m) return c;
    return (group < m1) ? group * k1 : m1 * k1 + (group - m1) * k2;
  endfunction

  function automatic int unsigned group_size(logic [511:0] desc, int unsigned group);
    return group_start(desc, group + 1) - group_start(desc, group);
  endfunction

  function automatic int unsigned group_of_block(logic [511:0] desc, int unsigned block);
    for (int unsigned group = 0; group < 8; group++) begin
      if (block < group_start(desc, group + 1)) return group;
    end
    return 8;
  endfunction

  // Block r of the j-th scheduled block; j itself without CBG_EN.
  function automatic int unsigned block_of(logic [511:0] desc, int unsigned index);
    int unsigned seen = 0;
    if (!desc[MZ_D_CBG_EN]) return index;
    for (int unsigned block = 0; block < desc[MZ_D_C+:8]; block++) begin
      if (desc[MZ_D_CBGTI + group_of_block(desc, block)]) begin
        if (seen == index) return block;
        seen++;
      end
    end
    return 255;
  endfunction

  function automatic int unsigned scheduled(logic [511:0] desc);
    int unsigned count = 0;
    for (int unsigned block = 0; block < desc[MZ_D_C+:8]; block++) begin
      count += desc[MZ_D_CBGTI + group_of_block(desc, block)];
    end
    return desc[MZ_D_CBG_EN] ? count : desc[MZ_D_C+:8];
  endfunction

  function automatic logic [7:0] below_mask(logic [511:0] desc);
    logic [7:0] mask = '0;
    for (int unsigned group = 0; group < groups_of(desc); group++) mask[group] = 1'b1;
    return mask;
  endfunction

  function automatic logic reads_context(logic [511:0] desc);
    return desc[MZ_D_CBG_EN] && ((desc[MZ_D_CBGTI+:8] & below_mask(desc)) != below_mask(desc));
  endfunction

  a_cbp_block :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_cbp_valid_o |-> mz_tbm_cbp_prm_o[MZ_P_CB+:8] == block_of(
      cbp_desc, asked_j
  ) &&
      mz_tbm_cbp_prm_o[MZ_P_E+:16] == ((asked_j < cbp_desc[MZ_D_EA_COUNT+:8]) ?
      cbp_desc[MZ_D_EA+:16] : cbp_desc[MZ_D_EB+:16]))
  else mz_check_pkg::fail($sformatf("tbm: a_cbp_block, index %0d block %0d",
    asked_j,
    mz_tbm_cbp_prm_o[MZ_P_CB+:8]
    ));

  logic job_decode;
  assign job_decode = mz_tbm_job_valid_i && mz_tbm_job_err_i == 8'd0 && mz_tbm_job_desc_i[MZ_D_OP+:2] == MZ_OP_DECODE;

  a_job_sched :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_decode && mz_tbm_job_desc_i[MZ_D_CBG_EN] |-> mz_tbm_job_sched_i == scheduled(
      mz_tbm_job_desc_i
  ))
  else mz_check_pkg::fail($sformatf("tbm: a_job_sched, C' %0d", mz_tbm_job_sched_i));

  // CONTEXT PULSES
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_ctx_valid_i |-> cbg_ctx_room)
  else mz_check_pkg::fail("tbm: a_ctx_room");

  a_ctx_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_ctx_valid_i |-> slot_valid[index_of(
      mz_tbm_ctx_job_i
  )] && slot_ctx_wait[index_of(
      mz_tbm_ctx_job_i
  )])
  else mz_check_pkg::fail("tbm: a_ctx_expected");

  a_ctx_wait_set :
  assert property (@(posedge clk) disable iff (!rst_n) job_decode |=> slot_ctx_wait[index_of(
      $past(mz_tbm_job_id_i)
  )] == reads_context(
      $past(mz_tbm_job_desc_i)
  ))
  else mz_check_pkg::fail("tbm: a_ctx_wait_set");

  a_done_after_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) (select_onehot & slot_ctx_wait) == '0)
  else mz_check_pkg::fail("tbm: a_done_after_ctx");

  // A group update reads and writes the table in two cycles.
  a_term_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) term_valid |=> !term_valid [* 3])
  else mz_check_pkg::fail("tbm: a_term_spacing");

  // GROUP MODEL
  // Passed blocks per group are counted here from the written events, and the groups not
  // carried are taken from the context pulse when its header matches.
  logic [         7:0] model_count [NUM_SLOTS][8];
  logic [MZ_X_USED-1:0] model_ctx  [NUM_SLOTS];
  logic                model_ctx_ok[NUM_SLOTS];
  logic                model_ctx_err[NUM_SLOTS];
  logic [         7:0] model_sched  [NUM_SLOTS];
  logic [         7:0] model_written[NUM_SLOTS];
  logic                model_cut    [NUM_SLOTS];  // a block dropped or ended by its abort

  function automatic logic header_matches(logic [511:0] desc, logic [X_USED-1:0] rec);
    return rec[MZ_X_C+:8] == desc[MZ_D_C+:8] && rec[MZ_X_M+:4] == groups_of(desc) &&
        rec[MZ_X_TBS+:24] == desc[MZ_D_TBS+:24];
  endfunction

  always_ff @(posedge clk) begin
    if (job_decode) begin
      for (int group = 0; group < 8; group++) model_count[index_of(mz_tbm_job_id_i)][group] <= 8'd0;
      model_ctx_ok[index_of(mz_tbm_job_id_i)]  <= 1'b0;
      model_ctx_err[index_of(mz_tbm_job_id_i)] <= 1'b0;
      model_sched[index_of(mz_tbm_job_id_i)]   <= mz_tbm_job_sched_i;
      model_written[index_of(mz_tbm_job_id_i)] <= 8'd0;
      model_cut[index_of(mz_tbm_job_id_i)]     <= 1'b0;
    end
    if (mz_tbm_cbw_valid_i && mz_tbm_cbw_ready_o) begin
      if (mz_tbm_cbw_aborted_i) begin
        model_cut[index_of(mz_tbm_cbw_job_i)] <= 1'b1;
      end else begin
        model_written[index_of(mz_tbm_cbw_job_i)] <= model_written[index_of(mz_tbm_cbw_job_i)] + 8'd1;
      end
    end
    if (mz_tbm_drop_valid_i) begin
      model_cut[index_of(mz_tbm_drop_job_i)] <= 1'b1;
    end
    if (mz_tbm_cbw_valid_i && mz_tbm_cbw_ready_o && mz_tbm_cbw_pass_i && !mz_tbm_cbw_aborted_i) begin
      model_count[index_of(
          mz_tbm_cbw_job_i
      )][group_of_block(
          desc_of_slot[index_of(mz_tbm_cbw_job_i)], mz_tbm_cbw_cb_i
      )] <= model_count[index_of(
          mz_tbm_cbw_job_i
      )][group_of_block(
          desc_of_slot[index_of(mz_tbm_cbw_job_i)], mz_tbm_cbw_cb_i
      )] +
          8'd1;
    end
    if (mz_tbm_ctx_valid_i) begin
      model_ctx[index_of(mz_tbm_ctx_job_i)] <= mz_tbm_ctx_rec_i;
      model_ctx_ok[index_of(mz_tbm_ctx_job_i)] <= !mz_tbm_ctx_err_i && header_matches(desc_of_slot[index_of(mz_tbm_ctx_job_i)],
                                                                    mz_tbm_ctx_rec_i);
      model_ctx_err[index_of(mz_tbm_ctx_job_i)] <= mz_tbm_ctx_err_i || !header_matches(desc_of_slot[index_of(mz_tbm_ctx_job_i)],
                                                                     mz_tbm_ctx_rec_i);
    end
  end

  logic [511:0] done_desc;
  logic         done_cbg;
  logic         done_aborted;
  logic [  7:0] done_ack_rule;
  logic [  7:0] done_passed_rule;
  logic [ 23:0] done_crc_rule;
  logic [  7:0] done_model_mismatch;

  assign done_desc = desc_of_slot[index_of(mz_tbm_done_job_o)];
  assign done_cbg = done_desc[MZ_D_CBG_EN];
  assign done_aborted = mz_tbm_done_rec_o[MZ_C_STATUS+:8] == MZ_ST_ABORTED;

  // An abort that came after every block completed leaves the completed job's groups
  logic done_incomplete;
  assign done_incomplete = done_aborted && (model_cut[index_of(mz_tbm_done_job_o)] ||
      model_written[index_of(mz_tbm_done_job_o)] != model_sched[index_of(mz_tbm_done_job_o)]);

  always_comb begin
    int unsigned slot;
    logic [31:0] lane;
    logic [31:0] stored;
    done_ack_rule       = '0;
    done_passed_rule    = '0;
    done_crc_rule       = '0;
    done_model_mismatch = '0;
    slot                = index_of(mz_tbm_done_job_o);
    for (int unsigned group = 0; group < 8; group++) begin
      lane = mz_tbm_done_ctx_o[MZ_XW_REC+MZ_X_GROUP+group*32+:32];
      stored = model_ctx_ok[slot] ? model_ctx[slot][MZ_X_GROUP+group*32+:32] : 32'd0;
      done_passed_rule += lane[MZ_X_PASSED+:8];
      done_crc_rule ^= lane[MZ_X_TERM+:24];
      done_ack_rule[group] = group < groups_of(done_desc) &&
          lane[MZ_X_PASSED+:8] == group_size(done_desc, group);
      if (group >= groups_of(done_desc)) begin
        done_model_mismatch[group] = lane != 32'd0;
      end else if (done_desc[MZ_D_CBGTI+group]) begin
        done_model_mismatch[group] = done_incomplete ? lane != 32'd0 :
            lane[MZ_X_PASSED+:8] != model_count[slot][group];
      end else begin
        done_model_mismatch[group] = lane != stored;
      end
    end
  end

  a_done_ctx_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && !done_cbg |-> mz_tbm_done_ctx_o == '0 && mz_tbm_done_rec_o[MZ_C_CBG_ACK+:8] == 8'd0 &&
      !mz_tbm_done_rec_o[MZ_C_CBG_CTX_ERR])
  else mz_check_pkg::fail("tbm: a_done_ctx_plain");

  a_done_ctx_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && done_cbg |-> mz_tbm_done_ctx_o[MZ_XW_EN] &&
      mz_tbm_done_ctx_o[MZ_XW_CARRIED+:8] == done_desc[MZ_D_CBGTI+:8] &&
      mz_tbm_done_ctx_o[MZ_XW_ADDR+:64] == done_desc[MZ_D_CBS_ADDR+:64] +
      64'(((done_desc[MZ_D_C+:8] + 3) / 4) * 64) &&
      mz_tbm_done_ctx_o[MZ_XW_REC+MZ_X_C+:8] == done_desc[MZ_D_C+:8] &&
      mz_tbm_done_ctx_o[MZ_XW_REC+MZ_X_M+:4] == groups_of(done_desc) &&
      mz_tbm_done_ctx_o[MZ_XW_REC+MZ_X_TBS+:24] == done_desc[MZ_D_TBS+:24] &&
      mz_tbm_done_ctx_o[MZ_XW_REC+12+:20] == '0 && mz_tbm_done_ctx_o[MZ_XW_REC+56+:8] == '0)
  else mz_check_pkg::fail("tbm: a_done_ctx_fields");

  a_done_groups_model :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_done_valid_o && done_cbg |-> done_model_mismatch == '0)
  else mz_check_pkg::fail($sformatf("tbm: a_done_groups_model, groups %b", done_model_mismatch));

  a_done_cbg_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && done_cbg && !done_aborted |->
      mz_tbm_done_rec_o[MZ_C_NUM_CB+:8] == done_desc[MZ_D_C+:8] &&
      mz_tbm_done_rec_o[MZ_C_CB_PASSED+:8] == done_passed_rule &&
      mz_tbm_done_rec_o[MZ_C_CBG_ACK+:8] == done_ack_rule &&
      mz_tbm_done_rec_o[MZ_C_TB_CRC+:24] == done_crc_rule &&
      mz_tbm_done_rec_o[MZ_C_TB_CRC_OK] == (done_crc_rule == 24'd0) &&
      mz_tbm_done_rec_o[MZ_C_CBG_CTX_ERR] == model_ctx_err[index_of(mz_tbm_done_job_o)] &&
      (mz_tbm_done_rec_o[MZ_C_STATUS+:8] == MZ_ST_OK) == (!mz_tbm_done_rec_o[MZ_C_DATA_WR_ERR] &&
      done_ack_rule == below_mask(done_desc) && done_crc_rule == 24'd0))
  else mz_check_pkg::fail("tbm: a_done_cbg_rules");

  a_cbw_known :
  assert property (@(posedge clk) disable iff (!rst_n) mz_tbm_cbw_valid_i |-> mz_tbm_cbw_cb_i != 8'hFF && !$isunknown(
      mz_tbm_cbw_tbcrc_i
  ))
  else mz_check_pkg::fail("tbm: a_cbw_known");

  // COMPLETION
  a_one_done_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select_onehot))
  else mz_check_pkg::fail("tbm: a_one_done_selected");

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o |-> mz_tbm_done_rec_o[7:0] inside {MZ_ST_OK, MZ_ST_DECODE_FAIL, MZ_ST_ABORTED, MZ_ST_WRITE_ERR})
  else mz_check_pkg::fail("tbm: a_done_status");

  a_done_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o |-> mz_tbm_done_rec_o[511:160] == '0 && mz_tbm_done_rec_o[63:8] == '0)
  else mz_check_pkg::fail("tbm: a_done_reserved_zero");

  a_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && mz_tbm_done_rec_o[7:0] != MZ_ST_ABORTED && !done_cbg |->
      mz_tbm_done_rec_o[MZ_C_CB_PASSED+:8] <= mz_tbm_done_rec_o[MZ_C_NUM_CB+:8] && mz_tbm_done_rec_o[MZ_C_NUM_CB+:8] != 8'd0)
  else mz_check_pkg::fail("tbm: a_done_counts");

  a_done_ok_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_tbm_done_valid_o && mz_tbm_done_rec_o[7:0] == MZ_ST_OK |->
      mz_tbm_done_rec_o[MZ_C_TB_CRC_OK] && mz_tbm_done_rec_o[MZ_C_CB_PASSED+:8] == mz_tbm_done_rec_o[MZ_C_NUM_CB+:8])
  else mz_check_pkg::fail("tbm: a_done_ok_rule");

  a_k0_known :
  assert property (@(posedge clk) disable iff (!rst_n) k0_done |-> !$isunknown({k0_done_value, k0_done_job}))
  else mz_check_pkg::fail("tbm: a_k0_known");

  // COVER
  c_two_jobs_ready :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) >= 2 && mz_tbm_done_valid_o);

  c_cbw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) mz_tbm_cbw_valid_i && !mz_tbm_cbw_ready_o);

  logic job_cbg;
  int unsigned job_c;
  int unsigned job_n;
  assign job_cbg = job_decode && mz_tbm_job_desc_i[MZ_D_CBG_EN];
  assign job_c = mz_tbm_job_desc_i[MZ_D_C+:8];
  assign job_n = mz_tbm_job_desc_i[MZ_D_CBG_MAX+:4];

  c_cbg_c_below_n :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_c < job_n);

  c_cbg_one_block :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_c == 1);

  c_cbg_even :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_cbg && job_c >= job_n && job_c % job_n == 0);

  c_cbg_uneven :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_cbg && job_c > job_n && job_c % job_n != 0);

  c_cbg_n2 :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_n == 2);

  c_cbg_n4 :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_n == 4);

  c_cbg_n6 :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_n == 6);

  c_cbg_n8 :
  cover property (@(posedge clk) disable iff (!rst_n) job_cbg && job_n == 8);

  c_cbg_ctx_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) mz_tbm_ctx_valid_i && mz_tbm_ctx_err_i);

  c_cbg_ctx_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) mz_tbm_ctx_valid_i && !mz_tbm_ctx_err_i && !header_matches(
      desc_of_slot[index_of(mz_tbm_ctx_job_i)], mz_tbm_ctx_rec_i
  ));

  c_cbg_ctx_stored :
  cover property (@(posedge clk) disable iff (!rst_n) mz_tbm_ctx_valid_i && !mz_tbm_ctx_err_i && header_matches(
      desc_of_slot[index_of(mz_tbm_ctx_job_i)], mz_tbm_ctx_rec_i
  ));

  // CBG TABLE HAZARDS
  // A term or merge in stage 1 read its row in the cycle before. A write of a lane it uses that was
  // presented in that cycle or is presented now is missing from the row.
  localparam logic [1:0] CBG_OP_TERM = 2'd0;
  localparam logic [1:0] CBG_OP_CTX = 2'd1;

  logic [7:0] cbg_prev_we;
  logic [5:0] cbg_prev_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbg_prev_we    <= '0;
      cbg_prev_index <= '0;
    end else begin
      cbg_prev_we    <= cbg_op2_we;
      cbg_prev_index <= cbg_op2_index;
    end
  end

  wire       cbg_reads = cbg_op1_valid && cbg_op1_kind != CBG_OP_CTX;
  wire [7:0] cbg_lanes = (cbg_op1_kind == CBG_OP_TERM) ? (8'd1 << cbg_term_group) : 8'hFF;

  a_cbg_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbg_reads |-> !(cbg_op2_index == cbg_op1_index && |(cbg_op2_we & cbg_lanes)) &&
      !(cbg_prev_index == cbg_op1_index && |(cbg_prev_we & cbg_lanes)))
  else mz_check_pkg::fail("tbm: a_cbg_read_after_write");

  c_cbg_aborted_waits :
  cover property (@(posedge clk) disable iff (!rst_n) |(slot_cbg & slot_ended & slot_ctx_wait));

  c_cbg_aborted_done :
  cover property (@(posedge clk) disable iff (!rst_n) mz_tbm_done_valid_o && done_cbg && done_aborted);

endmodule

bind mz_tbm mz_tbm_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .CBP_W    (CBP_W),
    .X_USED   (X_USED),
    .XW_W     (XW_W)
) u_tbm_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mz_tbm_job_valid_i  (mz_tbm_job_valid_i),
    .mz_tbm_job_id_i     (mz_tbm_job_id_i),
    .mz_tbm_job_err_i    (mz_tbm_job_err_i),
    .mz_tbm_job_desc_i   (mz_tbm_job_desc_i),
    .mz_tbm_job_sched_i  (mz_tbm_job_sched_i),
    .mz_tbm_ctx_valid_i  (mz_tbm_ctx_valid_i),
    .mz_tbm_ctx_job_i    (mz_tbm_ctx_job_i),
    .mz_tbm_ctx_err_i    (mz_tbm_ctx_err_i),
    .mz_tbm_ctx_rec_i    (mz_tbm_ctx_rec_i),
    .cbg_ctx_room        (cbg_ctx_room),
    .mz_tbm_cbq_valid_i  (mz_tbm_cbq_valid_i),
    .mz_tbm_cbq_ready_o  (mz_tbm_cbq_ready_o),
    .mz_tbm_cbq_job_i    (mz_tbm_cbq_job_i),
    .mz_tbm_cbq_cb_i     (mz_tbm_cbq_cb_i),
    .mz_tbm_cbp_valid_o  (mz_tbm_cbp_valid_o),
    .mz_tbm_cbp_ready_i  (mz_tbm_cbp_ready_i),
    .mz_tbm_cbp_prm_o    (mz_tbm_cbp_prm_o),
    .mz_tbm_wb_valid_i   (mz_tbm_wb_valid_i),
    .mz_tbm_wb_job_i     (mz_tbm_wb_job_i),
    .mz_tbm_drop_valid_i (mz_tbm_drop_valid_i),
    .mz_tbm_drop_job_i   (mz_tbm_drop_job_i),
    .mz_tbm_cbw_valid_i  (mz_tbm_cbw_valid_i),
    .mz_tbm_cbw_ready_o  (mz_tbm_cbw_ready_o),
    .mz_tbm_cbw_job_i    (mz_tbm_cbw_job_i),
    .mz_tbm_cbw_cb_i     (mz_tbm_cbw_cb_i),
    .mz_tbm_cbw_pass_i   (mz_tbm_cbw_pass_i),
    .mz_tbm_cbw_aborted_i(mz_tbm_cbw_aborted_i),
    .mz_tbm_cbw_tbcrc_i  (mz_tbm_cbw_tbcrc_i),
    .mz_tbm_done_valid_o (mz_tbm_done_valid_o),
    .mz_tbm_done_ready_i (mz_tbm_done_ready_i),
    .mz_tbm_done_job_o   (mz_tbm_done_job_o),
    .mz_tbm_done_rec_o   (mz_tbm_done_rec_o),
    .mz_tbm_done_ctx_o   (mz_tbm_done_ctx_o),
    .slot_valid          (slot_valid),
    .select_onehot       (select_onehot),
    .slot_cbg            (slot_cbg),
    .slot_ended          (slot_ended),
    .slot_ctx_wait       (slot_ctx_wait),
    .slot_finish         (slot_finish),
    .cbg_op1_valid       (u_cbg.op1_valid_q),
    .cbg_op1_kind        (u_cbg.op1_kind_q),
    .cbg_op1_index       (6'(u_cbg.op1_index_q)),
    .cbg_term_group      (u_cbg.term_group),
    .cbg_op2_we          (u_cbg.op2_we_q),
    .cbg_op2_index       (6'(u_cbg.op2_index_q)),
    .term_valid          (term_valid),
    .k0_done             (k0_done),
    .k0_done_value       (k0_done_value),
    .k0_done_job         (k0_done_job),
    .slot_bits           ((6'd1 << SLOT_W) - 6'd1)
);
