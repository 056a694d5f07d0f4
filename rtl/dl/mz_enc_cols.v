// Encoder code-word columns: row-sum passes gathered into 384-bit columns for the buffers.
module mz_enc_cols #(
    parameter integer LANES = 384
) (
    input wire clk,
    input wire rst_n,

    // ROW SUMS
    input wire             mz_enc_cols_out_i,    // the row sum is a pass of a code-word column
    input wire             mz_enc_cols_final_i,  // last pass of the column
    input wire [      1:0] mz_enc_cols_pass_i,
    input wire [      6:0] mz_enc_cols_col_i,
    input wire [LANES-1:0] mz_enc_cols_sum_i,
    input wire             mz_enc_cols_buf_i,
    input wire [      1:0] mz_enc_cols_log2p_i,

    // CODE-WORD BUFFERS
    output reg          mz_enc_cols_wr_en_o,
    output reg          mz_enc_cols_wr_buf_o,
    output reg  [  6:0] mz_enc_cols_wr_col_o,
    output reg  [383:0] mz_enc_cols_wr_data_o
);

  localparam integer COL_BITS = 384;
  localparam integer MAX_PASSES = COL_BITS / LANES;
  localparam integer PASS_W = (MAX_PASSES == 4) ? 2 : (MAX_PASSES == 2) ? 1 : 0;

  // PASSES
  // Pass p holds column bits i P + p in lane i. Bits from Zc up are zero.
  reg  [MAX_PASSES*LANES-1:0] parts_q;  // pass p at [LANES p +: LANES]
  wire [MAX_PASSES*LANES-1:0] parts;
  wire [      4*COL_BITS-1:0] columns;  // spread s at [COL_BITS s +: COL_BITS]
  wire                        column_done = mz_enc_cols_out_i && mz_enc_cols_final_i;
  genvar pass_index;
  genvar lane;
  genvar spread;

  generate
    for (pass_index = 0; pass_index < MAX_PASSES; pass_index = pass_index + 1) begin : g_part
      assign parts[pass_index*LANES+:LANES] = (mz_enc_cols_pass_i == pass_index) ?
          mz_enc_cols_sum_i : parts_q[pass_index*LANES+:LANES];

      always @(posedge clk) begin
        if (mz_enc_cols_out_i && (mz_enc_cols_pass_i == pass_index)) begin
          parts_q[pass_index*LANES+:LANES] <= mz_enc_cols_sum_i;
        end
      end
    end

    // INTERLEAVE
    for (spread = 0; spread < 4; spread = spread + 1) begin : g_spread
      for (lane = 0; lane < COL_BITS; lane = lane + 1) begin : g_bit
        if ((spread <= PASS_W) && ((lane >> spread) < LANES)) begin : g_used
          assign columns[spread*COL_BITS+lane] = parts[(lane%(1<<spread))*LANES+(lane>>spread)];
        end else begin : g_zero
          assign columns[spread*COL_BITS+lane] = 1'b0;
        end
      end
    end
  endgenerate

  // COLUMN WRITE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_enc_cols_wr_en_o <= 1'b0;
    end else begin
      mz_enc_cols_wr_en_o <= column_done;
    end
  end

  always @(posedge clk) begin
    if (column_done) begin
      mz_enc_cols_wr_buf_o  <= mz_enc_cols_buf_i;
      mz_enc_cols_wr_col_o  <= mz_enc_cols_col_i;
      mz_enc_cols_wr_data_o <= columns[mz_enc_cols_log2p_i*COL_BITS+:COL_BITS];
    end
  end

endmodule
