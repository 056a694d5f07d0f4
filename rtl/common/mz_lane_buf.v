// Buffer of 64 byte-wide RAMs, each with its own row address, for runs at any alignment.
module mz_lane_buf (
    input  wire         clk,
    // RUN WRITE
    input  wire         mz_lane_buf_wr_en_i,
    input  wire [ 14:0] mz_lane_buf_wr_start_i,
    input  wire [ 63:0] mz_lane_buf_wr_mask_i,
    input  wire [511:0] mz_lane_buf_wr_data_i,
    // RUN READ
    input  wire         mz_lane_buf_rd_en_i,
    input  wire [ 14:0] mz_lane_buf_rd_start_i,
    output wire [511:0] mz_lane_buf_rd_data_o    // the cycle after the read, lane l = e-index l mod 64
);

  // Lane l holds e-indices l mod 64, so a run from e-index s at any alignment takes one access:
  // lanes below s mod 64 use the next row.
  wire [14:0] start = mz_lane_buf_wr_en_i ? mz_lane_buf_wr_start_i : mz_lane_buf_rd_start_i;
  wire [63:0] next_row = ~({64{1'b1}} << start[5:0]);

  genvar lane;
  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_lane
      wire [8:0] row = start[14:6] + {8'd0, next_row[lane]};
      wire       write = mz_lane_buf_wr_en_i && mz_lane_buf_wr_mask_i[lane];

      mz_ram_sp #(
          .DEPTH(512),
          .WIDTH(8),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .en   (write || mz_lane_buf_rd_en_i),
          .we   (write),
          .addr (row),
          .wdata(mz_lane_buf_wr_data_i[lane*8+:8]),
          .rdata(mz_lane_buf_rd_data_o[lane*8+:8])
      );
    end
  endgenerate

endmodule
