// Job RAM and the code-block parameter pipeline of the transport-block manager.
module mz_tbm_cbp #(
    parameter SLOT_W = 2,
    parameter NUM_SLOTS = 32,  // 8 << SLOT_W, never overridden
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // JOB RAM WRITE
    input  wire                    mz_tbm_cbp_wr_en_i,
    input  wire [             5:0] mz_tbm_cbp_wr_job_i,
    input  wire [           511:0] mz_tbm_cbp_wr_desc_i,

    // K0 OF EVERY SLOT
    input  wire [   NUM_SLOTS-1:0] mz_tbm_cbp_k0_valid_i,
    input  wire [NUM_SLOTS*16-1:0] mz_tbm_cbp_k0_i,

    // GROUPS OF EVERY SLOT
    input  wire                    mz_tbm_cbp_groups_wr_en_i,
    input  wire [             5:0] mz_tbm_cbp_groups_wr_job_i,
    input  wire [            63:0] mz_tbm_cbp_groups_sched_ends_i,
    input  wire [            63:0] mz_tbm_cbp_groups_offsets_i,
    input  wire [   NUM_SLOTS-1:0] mz_tbm_cbp_groups_valid_i,

    // REQUEST
    input  wire                    mz_tbm_cbp_req_valid_i,
    output wire                    mz_tbm_cbp_req_ready_o,
    input  wire [             5:0] mz_tbm_cbp_req_job_i,
    input  wire [             7:0] mz_tbm_cbp_req_cb_i,  // j, the scheduled block

    // ANSWER
    output wire                    mz_tbm_cbp_valid_o,
    input  wire                    mz_tbm_cbp_ready_i,
    output wire [       CBP_W-1:0] mz_tbm_cbp_prm_o,
    output wire                    mz_tbm_cbp_idle_o
);

`include "mz_defs.vh"

  localparam INDEX_W = 3 + SLOT_W;
  localparam OUT_DEPTH = 4;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam LOW_W = 32;  // low half of a 64-bit address
  localparam HIGH_W = 64 - LOW_W;

  // Slot bits above SLOT_W are always zero in a job id.
  /* verilator lint_off UNUSEDSIGNAL */
  function [INDEX_W-1:0] slot_index;
    input [5:0] job;
    begin
      slot_index = {job[5:3], job[SLOT_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CREDITS
  // A request is taken only when the answer queue has room for it and every answer ahead of it.
  reg                  a_valid_q;
  reg                  b_valid_q;
  reg                  c_valid_q;
  reg                  d_valid_q;
  wire [  COUNT_W-1:0] out_count;
  wire [  COUNT_W-1:0] pending = out_count + {{(COUNT_W - 1) {1'b0}}, a_valid_q} +
      {{(COUNT_W - 1) {1'b0}}, b_valid_q} + {{(COUNT_W - 1) {1'b0}}, c_valid_q} +
      {{(COUNT_W - 1) {1'b0}}, d_valid_q};
  wire [  INDEX_W-1:0] req_index = slot_index(mz_tbm_cbp_req_job_i);
  wire                 k0_ready = mz_tbm_cbp_k0_valid_i[req_index] &&
      mz_tbm_cbp_groups_valid_i[req_index];
  wire                 req_fire;

  assign mz_tbm_cbp_req_ready_o = (pending < OUT_DEPTH[COUNT_W-1:0]) && k0_ready;
  assign req_fire = mz_tbm_cbp_req_valid_i && mz_tbm_cbp_req_ready_o;

  // JOB RAM
  wire [        511:0] desc;

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(512),
      .LANES(1)
  ) u_job_ram (
      .clk  (clk),
      .re   (req_fire),
      .raddr(req_index),
      .rdata(desc),
      .we   (mz_tbm_cbp_wr_en_i),
      .waddr(slot_index(mz_tbm_cbp_wr_job_i)),
      .wdata(mz_tbm_cbp_wr_desc_i)
  );

  // GROUP RAM
  wire [        127:0] groups;

  mz_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(128),
      .LANES(1)
  ) u_group_ram (
      .clk  (clk),
      .re   (req_fire),
      .raddr(req_index),
      .rdata(groups),
      .we   (mz_tbm_cbp_groups_wr_en_i),
      .waddr(slot_index(mz_tbm_cbp_groups_wr_job_i)),
      .wdata({mz_tbm_cbp_groups_offsets_i, mz_tbm_cbp_groups_sched_ends_i})
  );

  // STAGE A: RAM READ
  reg  [          5:0] a_job_q;
  reg  [          7:0] a_cb_q;
  reg  [         15:0] a_k0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_job_q   <= 6'd0;
      a_cb_q    <= 8'd0;
      a_k0_q    <= 16'd0;
    end else begin
      a_valid_q <= req_fire;
      if (req_fire) begin
        a_job_q <= mz_tbm_cbp_req_job_i;
        a_cb_q  <= mz_tbm_cbp_req_cb_i;
        a_k0_q  <= mz_tbm_cbp_k0_i[req_index*16+:16];
      end
    end
  end

  // STAGE B: FIELDS
  wire [ 7:0] d_c = desc[MZ_D_C+:8];
  wire [15:0] d_kp = desc[MZ_D_KP+:16];
  wire [15:0] d_ncb = desc[MZ_D_NCB+:16];
  wire [23:0] d_tbs = desc[MZ_D_TBS+:24];
  wire        multi = (d_c > 8'd1);
  wire [15:0] segment = multi ? (d_kp - 16'd24) : d_kp;
  wire [ 1:0] tb_sel = (d_tbs > 24'd3824) ? MZ_CRC_24A : MZ_CRC_16;
  wire [15:0] tb_crc_bits = (d_tbs > 24'd3824) ? 16'd24 : 16'd16;

  // BLOCK OF THE SCHEDULED INDEX
  // The first group whose scheduled blocks end after j is carried and holds the block.
  reg  [ 7:0] group_offset;

  integer group;

  always @(*) begin
    group_offset = 8'd0;
    for (group = 7; group >= 0; group = group - 1) begin
      if (a_cb_q < groups[group*8+:8]) begin
        group_offset = groups[64+group*8+:8];
      end
    end
  end

  wire [ 7:0] block = desc[MZ_D_CBG_EN] ? (a_cb_q + group_offset) : a_cb_q;
  wire [16:0] stride = ({1'b0, d_ncb} + 17'd63) & ~17'd63;
  wire [ 7:0] d_ea_count = desc[MZ_D_EA_COUNT+:8];
  wire [ 7:0] ea_blocks = (a_cb_q < d_ea_count) ? a_cb_q : d_ea_count;  // blocks of EA before this one

  reg  [15:0] b_e_q;
  reg  [15:0] b_k0_q;
  reg  [15:0] b_ncb_q;
  reg  [ 8:0] b_zc_q;
  reg         b_bg_q;
  reg  [ 3:0] b_qm_q;
  reg         b_new_data_q;
  reg         b_harq_en_q;
  reg  [15:0] b_kp_q;
  reg  [15:0] b_k_q;
  reg  [63:0] b_harq_base_q;
  reg  [16:0] b_stride_q;
  reg  [ 7:0] b_max_iter_q;
  reg         b_term_en_q;
  reg         b_ed_en_q;
  reg  [ 2:0] b_offset_q;
  reg  [ 7:0] b_ed_limit_q;
  reg  [ 9:0] b_t0_q;
  reg  [ 7:0] b_td_q;
  reg  [ 6:0] b_cover_q;
  reg  [ 1:0] b_crc_sel_q;
  reg  [ 5:0] b_job_q;
  reg  [ 7:0] b_cb_q;
  reg  [ 7:0] b_c_q;
  reg  [ 1:0] b_tb_sel_q;
  reg  [15:0] b_tb_bits_q;
  reg  [15:0] b_segment_q;
  reg  [63:0] b_out_base_q;
  reg  [12:0] b_segment_bytes_q;
  reg  [63:0] b_cbs_base_q;
  reg         b_soft_en_q;
  reg         b_harq_keep_q;
  reg  [63:0] b_soft_base_q;
  reg  [15:0] b_ea_q;
  reg  [15:0] b_eb_q;
  reg  [ 7:0] b_ea_blocks_q;
  reg  [ 7:0] b_eb_blocks_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q       <= 1'b0;
      b_e_q           <= 16'd0;
      b_k0_q          <= 16'd0;
      b_ncb_q         <= 16'd0;
      b_zc_q          <= 9'd0;
      b_bg_q          <= 1'b0;
      b_qm_q          <= 4'd0;
      b_new_data_q    <= 1'b0;
      b_harq_en_q     <= 1'b0;
      b_kp_q          <= 16'd0;
      b_k_q           <= 16'd0;
      b_harq_base_q   <= 64'd0;
      b_stride_q      <= 17'd0;
      b_max_iter_q    <= 8'd0;
      b_term_en_q     <= 1'b0;
      b_ed_en_q       <= 1'b0;
      b_offset_q      <= 3'd0;
      b_ed_limit_q    <= 8'd0;
      b_t0_q          <= 10'd0;
      b_td_q          <= 8'd0;
      b_cover_q       <= 7'd0;
      b_crc_sel_q     <= 2'd0;
      b_job_q         <= 6'd0;
      b_cb_q          <= 8'd0;
      b_c_q           <= 8'd0;
      b_tb_sel_q      <= 2'd0;
      b_tb_bits_q     <= 16'd0;
      b_segment_q     <= 16'd0;
      b_out_base_q    <= 64'd0;
      b_segment_bytes_q <= 13'd0;
      b_cbs_base_q    <= 64'd0;
      b_soft_en_q     <= 1'b0;
      b_harq_keep_q   <= 1'b0;
      b_soft_base_q   <= 64'd0;
      b_ea_q          <= 16'd0;
      b_eb_q          <= 16'd0;
      b_ea_blocks_q   <= 8'd0;
      b_eb_blocks_q   <= 8'd0;
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_e_q           <= (a_cb_q < d_ea_count) ? desc[MZ_D_EA+:16] : desc[MZ_D_EB+:16];
        b_k0_q          <= a_k0_q;
        b_ncb_q         <= d_ncb;
        b_zc_q          <= desc[MZ_D_ZC+:9];
        b_bg_q          <= desc[MZ_D_BG];
        b_qm_q          <= desc[MZ_D_QM+:4];
        b_new_data_q    <= desc[MZ_D_NEW_DATA];
        b_harq_en_q     <= desc[MZ_D_HARQ_EN];
        b_kp_q          <= d_kp;
        b_k_q           <= desc[MZ_D_K+:16];
        b_harq_base_q   <= desc[MZ_D_HARQ_ADDR+:64];
        b_stride_q      <= stride;
        b_max_iter_q    <= desc[MZ_D_MAX_ITER+:8];
        b_term_en_q     <= desc[MZ_D_TERM_EN];
        b_ed_en_q       <= desc[MZ_D_ED_EN];
        b_offset_q      <= desc[MZ_D_OFFSET+:3];
        b_ed_limit_q    <= desc[MZ_D_ED_LIMIT+:8];
        b_t0_q          <= desc[MZ_D_T0+:10];
        b_td_q          <= desc[MZ_D_TD+:8];
        b_cover_q       <= desc[MZ_D_COVER_COLS+:7];
        b_crc_sel_q     <= multi ? MZ_CRC_24B : tb_sel;
        b_job_q         <= a_job_q;
        b_cb_q          <= block;
        b_c_q           <= d_c;
        b_tb_sel_q      <= tb_sel;
        b_tb_bits_q     <= tb_crc_bits;
        b_segment_q     <= segment;
        b_out_base_q    <= desc[MZ_D_OUT_ADDR+:64];
        b_segment_bytes_q <= segment[15:3];
        b_cbs_base_q    <= desc[MZ_D_CBS_ADDR+:64];
        b_soft_en_q     <= desc[MZ_D_SOFT_EN];
        b_harq_keep_q   <= desc[MZ_D_HARQ_KEEP];
        b_soft_base_q   <= desc[MZ_D_IN_ADDR+:64];
        b_ea_q          <= desc[MZ_D_EA+:16];
        b_eb_q          <= desc[MZ_D_EB+:16];
        b_ea_blocks_q   <= ea_blocks;
        b_eb_blocks_q   <= a_cb_q - ea_blocks;
      end
    end
  end

  // STAGE C: OFFSETS AND PACKING
  // The RAM output is registered in stage B so that the offset products start from flops. The address
  // fields carry their bases here and get the offsets added in stage D.
  wire                last = (b_cb_q == b_c_q - 8'd1);
  wire [        24:0] harq_offset = b_cb_q * b_stride_q;
  wire [        20:0] out_offset = b_cb_q * b_segment_bytes_q;
  wire [        23:0] soft_offset = b_ea_blocks_q * b_ea_q + b_eb_blocks_q * b_eb_q;
  reg  [MZ_CBP_W-1:0] prm;

  always @(*) begin
    prm                                = {MZ_CBP_W{1'b0}};
    prm[MZ_P_E+:16]                    = b_e_q;
    prm[MZ_P_K0+:16]                   = b_k0_q;
    prm[MZ_P_NCB+:16]                  = b_ncb_q;
    prm[MZ_P_ZC+:9]                    = b_zc_q;
    prm[MZ_P_BG]                       = b_bg_q;
    prm[MZ_P_QM+:4]                    = b_qm_q;
    prm[MZ_P_NEW_DATA]                 = b_new_data_q;
    prm[MZ_P_HARQ_EN]                  = b_harq_en_q;
    prm[MZ_P_KP+:16]                   = b_kp_q;
    prm[MZ_P_K+:16]                    = b_k_q;
    prm[MZ_P_HARQ_ADDR+:64]            = b_harq_base_q;
    prm[MZ_P_MAX_ITER+:8]              = b_max_iter_q;
    prm[MZ_P_TERM_EN]                  = b_term_en_q;
    prm[MZ_P_ED_EN]                    = b_ed_en_q;
    prm[MZ_P_OFFSET+:3]                = b_offset_q;
    prm[MZ_P_ED_LIMIT+:8]              = b_ed_limit_q;
    prm[MZ_P_T0+:10]                   = b_t0_q;
    prm[MZ_P_TD+:8]                    = b_td_q;
    prm[MZ_P_COVER_COLS+:7]            = b_cover_q;
    prm[MZ_P_CRC_SEL+:2]               = b_crc_sel_q;
    prm[MZ_P_JOB+:6]                   = b_job_q;
    prm[MZ_P_CB+:8]                    = b_cb_q;
    prm[MZ_P_C+:8]                     = b_c_q;
    prm[MZ_P_TB_CRC_SEL+:2]            = b_tb_sel_q;
    prm[MZ_P_PAYLOAD_BITS+:16]         = last ? (b_segment_q - b_tb_bits_q) : b_segment_q;
    prm[MZ_P_SEG_BITS+:16]             = b_segment_q;
    prm[MZ_P_OUT_ADDR+:64]             = b_out_base_q;
    prm[MZ_P_CBS_ADDR+:64]             = b_cbs_base_q;
    prm[MZ_P_LAST_CB]                  = last;
    prm[MZ_P_SOFT_EN]                  = b_soft_en_q;
    prm[MZ_P_HARQ_KEEP]                = b_harq_keep_q;
    prm[MZ_P_SOFT_ADDR+:64]            = b_soft_base_q;
  end

  reg [MZ_CBP_W-1:0] c_prm_q;
  reg [        24:0] c_harq_offset_q;
  reg [        20:0] c_out_offset_q;
  reg [        23:0] c_soft_offset_q;
  reg [  HIGH_W-1:0] c_harq_high_q;
  reg [  HIGH_W-1:0] c_out_high_q;
  reg [  HIGH_W-1:0] c_cbs_high_q;
  reg [  HIGH_W-1:0] c_soft_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q       <= 1'b0;
      c_prm_q         <= {MZ_CBP_W{1'b0}};
      c_harq_offset_q <= 25'd0;
      c_out_offset_q  <= 21'd0;
      c_soft_offset_q <= 24'd0;
      c_harq_high_q   <= {HIGH_W{1'b0}};
      c_out_high_q    <= {HIGH_W{1'b0}};
      c_cbs_high_q    <= {HIGH_W{1'b0}};
      c_soft_high_q   <= {HIGH_W{1'b0}};
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_prm_q         <= prm;
        c_harq_offset_q <= harq_offset;
        c_out_offset_q  <= out_offset;
        c_soft_offset_q <= soft_offset;
        c_harq_high_q   <= b_harq_base_q[63:LOW_W] + 1'b1;
        c_out_high_q    <= b_out_base_q[63:LOW_W] + 1'b1;
        c_cbs_high_q    <= b_cbs_base_q[63:LOW_W] + 1'b1;
        c_soft_high_q   <= b_soft_base_q[63:LOW_W] + 1'b1;
      end
    end
  end

  // STAGE D: ADDRESSES
  // Every offset fits in the low half of an address, so the high half is either the base or the
  // base plus one from stage C, chosen by the carry of the low sum.
  wire [     LOW_W:0] harq_low = {1'b0, c_prm_q[MZ_P_HARQ_ADDR+:LOW_W]} + {8'd0, c_harq_offset_q};
  wire [     LOW_W:0] out_low = {1'b0, c_prm_q[MZ_P_OUT_ADDR+:LOW_W]} + {12'd0, c_out_offset_q};
  wire [        11:0] cbs_offset = {c_prm_q[MZ_P_CB+:8], 4'd0};
  wire [     LOW_W:0] cbs_low = {1'b0, c_prm_q[MZ_P_CBS_ADDR+:LOW_W]} + {21'd0, cbs_offset};
  wire [     LOW_W:0] soft_low = {1'b0, c_prm_q[MZ_P_SOFT_ADDR+:LOW_W]} + {9'd0, c_soft_offset_q};
  wire [  HIGH_W-1:0] harq_high = c_prm_q[MZ_P_HARQ_ADDR+LOW_W+:HIGH_W];
  wire [  HIGH_W-1:0] out_high = c_prm_q[MZ_P_OUT_ADDR+LOW_W+:HIGH_W];
  wire [  HIGH_W-1:0] cbs_high = c_prm_q[MZ_P_CBS_ADDR+LOW_W+:HIGH_W];
  wire [  HIGH_W-1:0] soft_high = c_prm_q[MZ_P_SOFT_ADDR+LOW_W+:HIGH_W];
  reg  [MZ_CBP_W-1:0] addressed;

  always @(*) begin
    addressed                               = c_prm_q;
    addressed[MZ_P_HARQ_ADDR+:LOW_W]        = harq_low[LOW_W-1:0];
    addressed[MZ_P_HARQ_ADDR+LOW_W+:HIGH_W] = harq_low[LOW_W] ? c_harq_high_q : harq_high;
    addressed[MZ_P_OUT_ADDR+:LOW_W]         = out_low[LOW_W-1:0];
    addressed[MZ_P_OUT_ADDR+LOW_W+:HIGH_W]  = out_low[LOW_W] ? c_out_high_q : out_high;
    addressed[MZ_P_CBS_ADDR+:LOW_W]         = cbs_low[LOW_W-1:0];
    addressed[MZ_P_CBS_ADDR+LOW_W+:HIGH_W]  = cbs_low[LOW_W] ? c_cbs_high_q : cbs_high;
    addressed[MZ_P_SOFT_ADDR+:LOW_W]        = soft_low[LOW_W-1:0];
    addressed[MZ_P_SOFT_ADDR+LOW_W+:HIGH_W] = soft_low[LOW_W] ? c_soft_high_q : soft_high;
  end

  reg [MZ_CBP_W-1:0] d_prm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_prm_q   <= {MZ_CBP_W{1'b0}};
    end else begin
      d_valid_q <= c_valid_q;
      if (c_valid_q) begin
        d_prm_q <= addressed;
      end
    end
  end

  // ANSWER QUEUE
  wire out_ready_unused;

  mz_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(MZ_CBP_W)
  ) u_answer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(d_valid_q),
      .push_ready(out_ready_unused),
      .push_data (d_prm_q),
      .pop_valid (mz_tbm_cbp_valid_o),
      .pop_ready (mz_tbm_cbp_ready_i),
      .pop_data  (mz_tbm_cbp_prm_o),
      .count     (out_count)
  );

  assign mz_tbm_cbp_idle_o = !a_valid_q && !b_valid_q && !c_valid_q && !d_valid_q &&
      (out_count == {COUNT_W{1'b0}});

endmodule
