// CBG contexts of the completion records in flight, kept emptied for a rewrite after a write error.
module mz_opk_ctx #(
    parameter XW_W = 393  // MZ_XW_W, never overridden
) (
    input  wire              clk,
    input  wire              rst_n,

    // RECORD TAKEN
    input  wire              mz_opk_ctx_take_i,
    input  wire [       2:0] mz_opk_ctx_take_queue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [XW_W-1:0]   mz_opk_ctx_take_ctx_i,  // address bits 5:0 unused
    /* verilator lint_on UNUSEDSIGNAL */

    // REWRITE
    input  wire [       2:0] mz_opk_ctx_queue_i,
    output wire              mz_opk_ctx_valid_o,
    output wire [      63:0] mz_opk_ctx_addr_o,
    output wire [     319:0] mz_opk_ctx_data_o,     // carried groups emptied
    output wire [       7:0] mz_opk_ctx_carried_o
);

`include "mz_defs.vh"

  // FIELDS OF THE CONTEXT TAKEN
  wire                 take_en = mz_opk_ctx_take_ctx_i[MZ_XW_EN];
  wire [          7:0] take_carried = mz_opk_ctx_take_ctx_i[MZ_XW_CARRIED+:MZ_CBG_GROUPS];
  wire [         63:6] take_addr = mz_opk_ctx_take_ctx_i[MZ_XW_ADDR+6+:58];
  wire [MZ_X_USED-1:0] take_record = mz_opk_ctx_take_ctx_i[MZ_XW_REC+:MZ_X_USED];

  // EMPTIED CONTEXT
  // A carried group is cleared whole, its term and its count.
  reg  [MZ_X_USED-1:0] take_emptied;

  integer group;

  always @(*) begin
    take_emptied = take_record;
    for (group = 0; group < MZ_CBG_GROUPS; group = group + 1) begin
      if (take_carried[group]) begin
        take_emptied[MZ_X_GROUP+group*MZ_X_GROUP_W+:MZ_X_GROUP_W] = {MZ_X_GROUP_W{1'b0}};
      end
    end
  end

  // STORE PER QUEUE
  reg  [MZ_NUM_QUEUES-1:0] valid_q;
  reg  [          63:6] addr_q    [0:MZ_NUM_QUEUES-1];
  reg  [MZ_X_USED-1:0] data_q    [0:MZ_NUM_QUEUES-1];
  reg  [           7:0] carried_q [0:MZ_NUM_QUEUES-1];

  genvar queue;

  generate
    for (queue = 0; queue < MZ_NUM_QUEUES; queue = queue + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[queue]   <= 1'b0;
          addr_q[queue]    <= 58'd0;
          data_q[queue]    <= {MZ_X_USED{1'b0}};
          carried_q[queue] <= 8'd0;
        end else if (mz_opk_ctx_take_i && (mz_opk_ctx_take_queue_i == queue)) begin
          valid_q[queue]   <= take_en;
          addr_q[queue]    <= take_addr;
          data_q[queue]    <= take_emptied;
          carried_q[queue] <= take_en ? take_carried : 8'd0;
        end
      end
    end
  endgenerate

  assign mz_opk_ctx_valid_o   = valid_q[mz_opk_ctx_queue_i];
  assign mz_opk_ctx_addr_o    = {addr_q[mz_opk_ctx_queue_i], 6'd0};
  assign mz_opk_ctx_data_o    = data_q[mz_opk_ctx_queue_i];
  assign mz_opk_ctx_carried_o = carried_q[mz_opk_ctx_queue_i];

endmodule
