// Code-block group table of the transport-block manager: group terms, stored contexts and the merge.
module mz_tbm_cbg #(
    parameter SLOT_W = 2,
    parameter NUM_SLOTS = 32,  // 8 << SLOT_W, never overridden
    parameter X_USED = 320,  // MZ_X_USED, never overridden
    parameter XW_W = 393  // MZ_XW_W, never overridden
) (
    input  wire                 clk,
    input  wire                 rst_n,

    // JOB START
    input  wire                 mz_tbm_cbg_start_valid_i,
    input  wire [          5:0] mz_tbm_cbg_start_job_i,
    input  wire [        511:0] mz_tbm_cbg_start_desc_i,

    // GROUPS TO THE PARAMETER SERVER
    output wire                 mz_tbm_cbg_groups_wr_en_o,
    output wire [          5:0] mz_tbm_cbg_groups_wr_job_o,
    output wire [         63:0] mz_tbm_cbg_groups_sched_ends_o,
    output wire [         63:0] mz_tbm_cbg_groups_offsets_o,
    output wire [NUM_SLOTS-1:0] mz_tbm_cbg_groups_valid_o,
    output wire [NUM_SLOTS-1:0] mz_tbm_cbg_slot_cbg_o,

    // TERMS
    input  wire                 mz_tbm_cbg_term_valid_i,
    input  wire [          5:0] mz_tbm_cbg_term_job_i,
    input  wire [          7:0] mz_tbm_cbg_term_cb_i,
    input  wire                 mz_tbm_cbg_term_pass_i,
    input  wire [         23:0] mz_tbm_cbg_term_value_i,

    // CONTEXT
    input  wire                 mz_tbm_cbg_ctx_valid_i,
    input  wire [          5:0] mz_tbm_cbg_ctx_job_i,
    input  wire                 mz_tbm_cbg_ctx_err_i,
    input  wire [   X_USED-1:0] mz_tbm_cbg_ctx_rec_i,
    output wire                 mz_tbm_cbg_ctx_room_o,

    // MERGE
    input  wire [NUM_SLOTS-1:0] mz_tbm_cbg_finish_i,
    input  wire [NUM_SLOTS-1:0] mz_tbm_cbg_aborted_i,
    output wire [NUM_SLOTS-1:0] mz_tbm_cbg_merged_o,
    output wire [NUM_SLOTS-1:0] mz_tbm_cbg_ctx_wait_o,

    // RESULT
    output reg  [          7:0] mz_tbm_cbg_result_ack_o,
    output reg  [          7:0] mz_tbm_cbg_result_passed_o,
    output reg  [         23:0] mz_tbm_cbg_result_remainder_o,
    output reg                  mz_tbm_cbg_result_all_o,
    output reg                  mz_tbm_cbg_result_ctx_err_o,
    output reg  [     XW_W-1:0] mz_tbm_cbg_result_ctx_o,
    output wire                 mz_tbm_cbg_idle_o
);

`include "mz_defs.vh"

  localparam INDEX_W = 3 + SLOT_W;
  localparam GROUPS = MZ_CBG_GROUPS;
  localparam ROW_W = GROUPS * MZ_X_GROUP_W;
  localparam QUEUE_W = 6 + 8 + 4 + 8;
  localparam CTX_W = 6 + 1 + X_USED;
  localparam INFO_W = 24 + 64;

  localparam [1:0] OP_TERM = 2'd0;
  localparam [1:0] OP_CTX = 2'd1;
  localparam [1:0] OP_MERGE = 2'd2;

  // Slot bits above SLOT_W are always zero in a job id.
  /* verilator lint_off UNUSEDSIGNAL */
  function [INDEX_W-1:0] slot_index;
    input [5:0] job;
    begin
      slot_index = {job[5:3], job[SLOT_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB START FIELDS
  wire [        7:0] new_c = mz_tbm_cbg_start_desc_i[MZ_D_C+:8];
  wire [        3:0] new_n = mz_tbm_cbg_start_desc_i[MZ_D_CBG_MAX+:4];
  wire [        7:0] new_carried = mz_tbm_cbg_start_desc_i[MZ_D_CBGTI+:8];
  wire               new_cbg = mz_tbm_cbg_start_desc_i[MZ_D_CBG_EN];
  wire [        3:0] new_m = (new_c < {4'd0, new_n}) ? new_c[3:0] : new_n;
  wire [INDEX_W-1:0] start_index = slot_index(mz_tbm_cbg_start_job_i);
  reg  [ GROUPS-1:0] new_below;

  integer group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      new_below[group] = (group < new_m);
    end
  end

  // A context is read when a group below M is left out.
  wire new_reads = new_cbg && ((new_carried & new_below) != new_below);

  // GROUP BOUNDARIES
  wire               queue_valid;
  wire               queue_ready;
  wire [QUEUE_W-1:0] queue_data;
  wire               queue_push_ready_unused;
  wire [  INDEX_W:0] queue_count_unused;
  wire               groups_done;
  wire [        5:0] groups_job;
  wire [       63:0] groups_ends;
  wire               groups_idle;

  mz_fifo #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(QUEUE_W)
  ) u_group_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_tbm_cbg_start_valid_i && new_cbg),
      .push_ready(queue_push_ready_unused),
      .push_data ({mz_tbm_cbg_start_job_i, new_c, new_n, new_carried}),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_data),
      .count     (queue_count_unused)
  );

  mz_tbm_groups u_groups (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .mz_tbm_groups_in_valid_i      (queue_valid),
      .mz_tbm_groups_in_ready_o      (queue_ready),
      .mz_tbm_groups_in_job_i        (queue_data[QUEUE_W-1-:6]),
      .mz_tbm_groups_in_c_i          (queue_data[QUEUE_W-7-:8]),
      .mz_tbm_groups_in_n_i          (queue_data[QUEUE_W-15-:4]),
      .mz_tbm_groups_in_carried_i    (queue_data[7:0]),
      .mz_tbm_groups_out_valid_o     (groups_done),
      .mz_tbm_groups_out_job_o       (groups_job),
      .mz_tbm_groups_out_ends_o      (groups_ends),
      .mz_tbm_groups_out_sched_ends_o(mz_tbm_cbg_groups_sched_ends_o),
      .mz_tbm_groups_out_offsets_o   (mz_tbm_cbg_groups_offsets_o),
      .mz_tbm_groups_idle_o          (groups_idle)
  );

  assign mz_tbm_cbg_groups_wr_en_o  = groups_done;
  assign mz_tbm_cbg_groups_wr_job_o = groups_job;

  // CONTEXT QUEUE
  // A term update holds the queue for a cycle at most once in 27 cycles, and a burst of pulses is
  // at most one per job slot long, so at most three entries are ever held.
  wire             ctx_valid;
  wire             ctx_pop;
  wire [CTX_W-1:0] ctx_data;
  wire [      2:0] ctx_count_unused;

  mz_fifo #(
      .DEPTH(4),
      .WIDTH(CTX_W)
  ) u_ctx_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_tbm_cbg_ctx_valid_i),
      .push_ready(mz_tbm_cbg_ctx_room_o),
      .push_data ({mz_tbm_cbg_ctx_job_i, mz_tbm_cbg_ctx_err_i, mz_tbm_cbg_ctx_rec_i}),
      .pop_valid (ctx_valid),
      .pop_ready (ctx_pop),
      .pop_data  (ctx_data),
      .count     (ctx_count_unused)
  );

  // PER-SLOT FLAGS
  reg             cbg_q        [0:NUM_SLOTS-1];
  reg  [     7:0] c_q          [0:NUM_SLOTS-1];
  reg  [     3:0] m_q          [0:NUM_SLOTS-1];
  reg  [     7:0] carried_q    [0:NUM_SLOTS-1];
  reg  [     7:0] touched_q    [0:NUM_SLOTS-1];
  reg             groups_valid_q[0:NUM_SLOTS-1];
  reg             ctx_wait_q   [0:NUM_SLOTS-1];
  reg             ctx_ok_q     [0:NUM_SLOTS-1];
  reg             ctx_err_q    [0:NUM_SLOTS-1];

  genvar slot;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_flags
      assign mz_tbm_cbg_groups_valid_o[slot] = groups_valid_q[slot];
      assign mz_tbm_cbg_slot_cbg_o[slot]     = cbg_q[slot];
      assign mz_tbm_cbg_ctx_wait_o[slot]     = ctx_wait_q[slot];
    end
  endgenerate

  // OPERATION ISSUE
  // One operation a cycle reads the table, bounds and job information of its slot. A term or
  // context writes the table two cycles after its read, from registers, and a read of the word
  // written in the same cycle returns the old word. A merge therefore waits until no write is in
  // the two stages behind the read.
  reg                  op1_valid_q;
  reg  [          1:0] op1_kind_q;
  reg  [  INDEX_W-1:0] op1_index_q;
  reg                  op2_valid_q;
  reg                  holder_valid_q;
  wire [NUM_SLOTS-1:0] ready_vector;
  reg  [  INDEX_W-1:0] ready_index;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_ready
      assign ready_vector[slot] = mz_tbm_cbg_finish_i[slot] && cbg_q[slot] && !ctx_wait_q[slot];
    end
  endgenerate

  wire [NUM_SLOTS-1:0] ready_lowest = ready_vector & (~ready_vector + 1'b1);

  integer pick;

  always @(*) begin
    ready_index = {INDEX_W{1'b0}};
    for (pick = 0; pick < NUM_SLOTS; pick = pick + 1) begin
      if (ready_lowest[pick]) begin
        ready_index = ready_index | pick[INDEX_W-1:0];
      end
    end
  end

  // MERGE PICK
  // The slot to merge is picked a cycle ahead of its read, so that the read address comes from a
  // register. One merge is out at a time, from its pick until the holder lets it go.
  reg                pick_valid_q;
  reg  [INDEX_W-1:0] pick_index_q;
  wire               merge_out = pick_valid_q || (op1_valid_q && (op1_kind_q == OP_MERGE)) ||
      holder_valid_q;

  wire               term_go = mz_tbm_cbg_term_valid_i;
  wire               ctx_go = ctx_valid && !term_go;
  wire               merge_go = pick_valid_q && !term_go && !ctx_valid && !op1_valid_q &&
      !op2_valid_q;
  wire               op_go = term_go || ctx_go || merge_go;
  wire [INDEX_W-1:0] op_index = term_go ? slot_index(mz_tbm_cbg_term_job_i) :
      ctx_go ? slot_index(ctx_data[CTX_W-1-:6]) : pick_index_q;

  assign ctx_pop = ctx_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_index_q <= {INDEX_W{1'b0}};
    end else if (merge_go) begin
      pick_valid_q <= 1'b0;
    end else if (!merge_out && (|ready_vector)) begin
      pick_valid_q <= 1'b1;
      pick_index_q <= ready_index;
    end
  end

  // RAMS
  reg  [    ROW_W-1:0] table_wdata;
  reg  [   GROUPS-1:0] table_we;
  reg  [   GROUPS-1:0] op2_we_q;
  reg  [  INDEX_W-1:0] op2_index_q;
  reg  [    ROW_W-1:0] op2_wdata_q;
  wire [    ROW_W-1:0] table_row;
  wire [         63:0] bounds_row;
  wire [   INFO_W-1:0] info_row;

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(ROW_W),
      .LANES(GROUPS)
  ) u_table (
      .clk  (clk),
      .re   (op_go),
      .raddr(op_index),
      .rdata(table_row),
      .we   (op2_we_q),
      .waddr(op2_index_q),
      .wdata(op2_wdata_q)
  );

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(64),
      .LANES(1)
  ) u_bounds (
      .clk  (clk),
      .re   (op_go),
      .raddr(op_index),
      .rdata(bounds_row),
      .we   (groups_done),
      .waddr(slot_index(groups_job)),
      .wdata(groups_ends)
  );

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(INFO_W),
      .LANES(1)
  ) u_info (
      .clk  (clk),
      .re   (op_go),
      .raddr(op_index),
      .rdata(info_row),
      .we   (mz_tbm_cbg_start_valid_i && new_cbg),
      .waddr(start_index),
      .wdata({mz_tbm_cbg_start_desc_i[MZ_D_TBS+:24], mz_tbm_cbg_start_desc_i[MZ_D_CBS_ADDR+:64]})
  );

  // STAGE 1 FIELDS
  // The flags of a merge are taken at its issue from the registered pick. Nothing changes them
  // before the merge, because no term or context is then in stage 1 and no job can start in a
  // slot that is still finished.
  reg  [        7:0] op1_cb_q;
  reg                op1_pass_q;
  reg  [       23:0] op1_value_q;
  reg                op1_err_q;
  reg  [        7:0] op1_ctx_c_q;
  reg  [        3:0] op1_ctx_m_q;
  reg  [       23:0] op1_ctx_tbs_q;
  reg  [  ROW_W-1:0] op1_ctx_groups_q;
  reg  [        7:0] op1_merge_c_q;
  reg  [        7:0] op1_merge_lines_q;  // context record lines, ceil(C/4)
  reg  [        3:0] op1_merge_m_q;
  reg  [ GROUPS-1:0] op1_merge_carried_q;
  reg  [ GROUPS-1:0] op1_merge_touched_q;
  reg                op1_merge_stored_q;
  reg                op1_merge_ctx_err_q;
  reg                op1_merge_aborted_q;
  wire [        7:0] pick_c = c_q[pick_index_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1_valid_q         <= 1'b0;
      op1_kind_q          <= OP_TERM;
      op1_index_q         <= {INDEX_W{1'b0}};
      op1_cb_q            <= 8'd0;
      op1_pass_q          <= 1'b0;
      op1_value_q         <= 24'd0;
      op1_err_q           <= 1'b0;
      op1_ctx_c_q         <= 8'd0;
      op1_ctx_m_q         <= 4'd0;
      op1_ctx_tbs_q       <= 24'd0;
      op1_ctx_groups_q    <= {ROW_W{1'b0}};
      op1_merge_c_q       <= 8'd0;
      op1_merge_lines_q   <= 8'd0;
      op1_merge_m_q       <= 4'd0;
      op1_merge_carried_q <= {GROUPS{1'b0}};
      op1_merge_touched_q <= {GROUPS{1'b0}};
      op1_merge_stored_q  <= 1'b0;
      op1_merge_ctx_err_q <= 1'b0;
      op1_merge_aborted_q <= 1'b0;
    end else begin
      op1_valid_q <= op_go;
      if (op_go) begin
        op1_kind_q  <= term_go ? OP_TERM : ctx_go ? OP_CTX : OP_MERGE;
        op1_index_q <= op_index;
      end
      if (term_go) begin
        op1_cb_q    <= mz_tbm_cbg_term_cb_i;
        op1_pass_q  <= mz_tbm_cbg_term_pass_i;
        op1_value_q <= mz_tbm_cbg_term_value_i;
      end
      if (ctx_go) begin
        op1_err_q        <= ctx_data[X_USED];
        op1_ctx_c_q      <= ctx_data[MZ_X_C+:8];
        op1_ctx_m_q      <= ctx_data[MZ_X_M+:4];
        op1_ctx_tbs_q    <= ctx_data[MZ_X_TBS+:24];
        op1_ctx_groups_q <= ctx_data[MZ_X_GROUP+:ROW_W];
      end
      if (merge_go) begin
        op1_merge_c_q       <= pick_c;
        op1_merge_lines_q   <= {2'd0, pick_c[7:2]} + {7'd0, |pick_c[1:0]};
        op1_merge_m_q       <= m_q[pick_index_q];
        op1_merge_carried_q <= carried_q[pick_index_q];
        op1_merge_touched_q <= touched_q[pick_index_q];
        op1_merge_stored_q  <= ctx_ok_q[pick_index_q];
        op1_merge_ctx_err_q <= ctx_err_q[pick_index_q];
        op1_merge_aborted_q <= mz_tbm_cbg_aborted_i[pick_index_q];
      end
    end
  end

  wire op1_term = op1_valid_q && (op1_kind_q == OP_TERM);
  wire op1_ctx = op1_valid_q && (op1_kind_q == OP_CTX);
  wire op1_merge = op1_valid_q && (op1_kind_q == OP_MERGE);

  // TERM UPDATE
  // The group of block r is the number of group ends at or below r.
  reg  [               2:0] term_group;
  reg  [MZ_X_GROUP_W-1:0] term_old;
  reg  [MZ_X_GROUP_W-1:0] term_new;

  always @(*) begin
    term_group = 3'd0;
    for (group = 0; group < GROUPS - 1; group = group + 1) begin
      if (bounds_row[group*8+:8] <= op1_cb_q) begin
        term_group = term_group + 3'd1;
      end
    end
    term_old = table_row[term_group*MZ_X_GROUP_W+:MZ_X_GROUP_W];
    if (!touched_q[op1_index_q][term_group]) begin
      term_old = {MZ_X_GROUP_W{1'b0}};
    end
    term_new                       = {MZ_X_GROUP_W{1'b0}};
    term_new[MZ_X_TERM+:24]        = term_old[MZ_X_TERM+:24] ^ op1_value_q;
    term_new[MZ_X_PASSED+:8]       = term_old[MZ_X_PASSED+:8] + {7'd0, op1_pass_q};
  end

  // CONTEXT HEADER
  // A read error or a header of another transport block leaves the groups not carried empty.
  wire ctx_good = !op1_err_q && (op1_ctx_c_q == c_q[op1_index_q]) &&
      (op1_ctx_m_q == m_q[op1_index_q]) && (op1_ctx_tbs_q == info_row[64+:24]);

  always @(*) begin
    table_we    = {GROUPS{1'b0}};
    table_wdata = op1_ctx_groups_q;
    if (op1_term) begin
      table_we    = {{(GROUPS - 1) {1'b0}}, 1'b1} << term_group;
      table_wdata = {GROUPS{term_new}};
    end else if (op1_ctx && ctx_good) begin
      table_we = ~carried_q[op1_index_q];
    end
  end

  // TABLE WRITE STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op2_valid_q <= 1'b0;
      op2_we_q    <= {GROUPS{1'b0}};
      op2_index_q <= {INDEX_W{1'b0}};
    end else begin
      op2_valid_q <= op1_term || op1_ctx;
      op2_we_q    <= table_we;
      op2_index_q <= op1_index_q;
    end
  end

  always @(posedge clk) begin
    if (op1_term || op1_ctx) begin
      op2_wdata_q <= table_wdata;
    end
  end

  // FLAG UPDATES
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NUM_SLOTS; index = index + 1) begin
        cbg_q[index]          <= 1'b0;
        c_q[index]            <= 8'd0;
        m_q[index]            <= 4'd0;
        carried_q[index]      <= 8'd0;
        touched_q[index]      <= 8'd0;
        groups_valid_q[index] <= 1'b0;
        ctx_wait_q[index]     <= 1'b0;
        ctx_ok_q[index]       <= 1'b0;
        ctx_err_q[index]      <= 1'b0;
      end
    end else begin
      if (mz_tbm_cbg_start_valid_i) begin
        cbg_q[start_index]          <= new_cbg;
        c_q[start_index]            <= new_c;
        m_q[start_index]            <= new_m;
        carried_q[start_index]      <= new_carried;
        touched_q[start_index]      <= 8'd0;
        groups_valid_q[start_index] <= !new_cbg;
        ctx_wait_q[start_index]     <= new_reads;
        ctx_ok_q[start_index]       <= 1'b0;
        ctx_err_q[start_index]      <= 1'b0;
      end
      if (groups_done) begin
        groups_valid_q[slot_index(groups_job)] <= 1'b1;
      end
      if (op1_term) begin
        touched_q[op1_index_q][term_group] <= 1'b1;
      end
      if (op1_ctx) begin
        ctx_wait_q[op1_index_q] <= 1'b0;
        ctx_ok_q[op1_index_q]   <= ctx_good;
        ctx_err_q[op1_index_q]  <= !ctx_good;
      end
    end
  end

  // MERGE
  wire [ ROW_W-1:0] merged_groups_unused;
  wire [ ROW_W-1:0] merged_kept;
  wire [      23:0] merged_remainder;
  wire [       7:0] merged_passed;
  wire [GROUPS-1:0] merged_ack;
  wire              merged_all;
  wire [GROUPS-1:0] from_table_unused;
  wire [GROUPS-1:0] from_context_unused;

  mz_tbm_cbg_merge u_merge (
      .mz_tbm_cbg_merge_m_i           (op1_merge_m_q),
      .mz_tbm_cbg_merge_carried_i     (op1_merge_carried_q),
      .mz_tbm_cbg_merge_ends_i        (bounds_row),
      .mz_tbm_cbg_merge_aborted_i     (op1_merge_aborted_q),
      .mz_tbm_cbg_merge_row_i         (table_row),
      .mz_tbm_cbg_merge_touched_i     (op1_merge_touched_q),
      .mz_tbm_cbg_merge_stored_i      (op1_merge_stored_q),
      .mz_tbm_cbg_merge_from_table_o  (from_table_unused),
      .mz_tbm_cbg_merge_from_context_o(from_context_unused),
      .mz_tbm_cbg_merge_groups_o      (merged_groups_unused),
      .mz_tbm_cbg_merge_kept_o        (merged_kept),
      .mz_tbm_cbg_merge_remainder_o   (merged_remainder),
      .mz_tbm_cbg_merge_passed_o      (merged_passed),
      .mz_tbm_cbg_merge_ack_o         (merged_ack),
      .mz_tbm_cbg_merge_all_o         (merged_all)
  );

  // CONTEXT TO WRITE
  wire [     63:0] ctx_address = info_row[63:0] + {50'd0, op1_merge_lines_q, 6'd0};
  reg  [ XW_W-1:0] ctx_write;

  always @(*) begin
    ctx_write                              = {XW_W{1'b0}};
    ctx_write[MZ_XW_EN]                    = 1'b1;
    ctx_write[MZ_XW_CARRIED+:8]            = op1_merge_carried_q;
    ctx_write[MZ_XW_ADDR+:64]              = ctx_address;
    ctx_write[MZ_XW_REC+MZ_X_C+:8]         = op1_merge_c_q;
    ctx_write[MZ_XW_REC+MZ_X_M+:4]         = op1_merge_m_q;
    ctx_write[MZ_XW_REC+MZ_X_TBS+:24]      = info_row[64+:24];
    ctx_write[MZ_XW_REC+MZ_X_GROUP+:ROW_W] = merged_kept;
  end

  // RESULT HOLDER
  // The holder keeps one merged job until the job is no longer finished, which is the case from
  // the cycle after its completion is taken, or until its abort changed, and the merge is then done
  // again. Leaving the take out of the release keeps the completion select off this path.
  reg  [INDEX_W-1:0] holder_index_q;
  reg                holder_aborted_q;
  wire               holder_finished = mz_tbm_cbg_finish_i[holder_index_q] &&
      (mz_tbm_cbg_aborted_i[holder_index_q] == holder_aborted_q);
  wire               holder_release = holder_valid_q && !holder_finished;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid_q                <= 1'b0;
      holder_index_q                <= {INDEX_W{1'b0}};
      holder_aborted_q              <= 1'b0;
      mz_tbm_cbg_result_ack_o       <= 8'd0;
      mz_tbm_cbg_result_passed_o    <= 8'd0;
      mz_tbm_cbg_result_remainder_o <= 24'd0;
      mz_tbm_cbg_result_all_o       <= 1'b0;
      mz_tbm_cbg_result_ctx_err_o   <= 1'b0;
      mz_tbm_cbg_result_ctx_o       <= {XW_W{1'b0}};
    end else if (op1_merge) begin
      holder_valid_q                <= 1'b1;
      holder_index_q                <= op1_index_q;
      holder_aborted_q              <= op1_merge_aborted_q;
      mz_tbm_cbg_result_ack_o       <= merged_ack;
      mz_tbm_cbg_result_passed_o    <= merged_passed;
      mz_tbm_cbg_result_remainder_o <= merged_remainder;
      mz_tbm_cbg_result_all_o       <= merged_all;
      mz_tbm_cbg_result_ctx_err_o   <= op1_merge_ctx_err_q;
      mz_tbm_cbg_result_ctx_o       <= ctx_write;
    end else if (holder_release) begin
      holder_valid_q <= 1'b0;
    end
  end

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_merged
      assign mz_tbm_cbg_merged_o[slot] = holder_valid_q && (holder_index_q == slot) &&
          holder_finished;
    end
  endgenerate

  assign mz_tbm_cbg_idle_o = groups_idle && !queue_valid && !ctx_valid && !pick_valid_q &&
      !op1_valid_q && !op2_valid_q;

endmodule
