// HARQ write-back results of code blocks, held until the block's status record takes them.
module mz_opk_wbt #(
    parameter ENTRIES = 8
) (
    input  wire       clk,
    input  wire       rst_n,

    // WRITE-BACK DONE
    input  wire       mz_opk_wbt_wb_valid_i,
    input  wire [5:0] mz_opk_wbt_wb_job_i,
    input  wire [7:0] mz_opk_wbt_wb_cb_i,
    input  wire       mz_opk_wbt_wb_rd_err_i,
    input  wire       mz_opk_wbt_wb_wr_err_i,

    // LOOKUP AND RELEASE
    input  wire [5:0] mz_opk_wbt_find_job_i,
    input  wire [7:0] mz_opk_wbt_find_cb_i,
    output wire       mz_opk_wbt_found_o,
    output wire       mz_opk_wbt_rd_err_o,
    output wire       mz_opk_wbt_wr_err_o,
    input  wire       mz_opk_wbt_take_i,         // release the found entry
    input  wire       mz_opk_wbt_drop_valid_i,   // release a dropped block
    input  wire [5:0] mz_opk_wbt_drop_job_i,
    input  wire [7:0] mz_opk_wbt_drop_cb_i,
    input  wire       mz_opk_wbt_done_valid_i,   // release every entry of a completed job
    input  wire [5:0] mz_opk_wbt_done_job_i,
    output wire       mz_opk_wbt_full_o
);

  reg  [ENTRIES-1:0] valid_q;
  reg  [        5:0] job_q    [0:ENTRIES-1];
  reg  [        7:0] cb_q     [0:ENTRIES-1];
  reg  [ENTRIES-1:0] rd_err_q;
  reg  [ENTRIES-1:0] wr_err_q;

  wire [ENTRIES-1:0] found;
  wire [ENTRIES-1:0] release_entry;
  wire [ENTRIES-1:0] free = ~valid_q;
  wire [ENTRIES-1:0] allocate = mz_opk_wbt_wb_valid_i ? (free & (~free + 1'b1)) : {ENTRIES{1'b0}};

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign found[entry] = valid_q[entry] && (job_q[entry] == mz_opk_wbt_find_job_i) &&
          (cb_q[entry] == mz_opk_wbt_find_cb_i);
      assign release_entry[entry] = valid_q[entry] && (
          (mz_opk_wbt_take_i && found[entry]) ||
          (mz_opk_wbt_drop_valid_i && (job_q[entry] == mz_opk_wbt_drop_job_i) &&
           (cb_q[entry] == mz_opk_wbt_drop_cb_i)) ||
          (mz_opk_wbt_done_valid_i && (job_q[entry] == mz_opk_wbt_done_job_i)));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[entry]  <= 1'b0;
          job_q[entry]    <= 6'd0;
          cb_q[entry]     <= 8'd0;
          rd_err_q[entry] <= 1'b0;
          wr_err_q[entry] <= 1'b0;
        end else if (allocate[entry]) begin
          valid_q[entry]  <= 1'b1;
          job_q[entry]    <= mz_opk_wbt_wb_job_i;
          cb_q[entry]     <= mz_opk_wbt_wb_cb_i;
          rd_err_q[entry] <= mz_opk_wbt_wb_rd_err_i;
          wr_err_q[entry] <= mz_opk_wbt_wb_wr_err_i;
        end else if (release_entry[entry]) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  endgenerate

  assign mz_opk_wbt_found_o  = |found;
  assign mz_opk_wbt_rd_err_o = |(found & rd_err_q);
  assign mz_opk_wbt_wr_err_o = |(found & wr_err_q);
  assign mz_opk_wbt_full_o   = &valid_q;

endmodule
