// Product of two remainders modulo the CRC24A, CRC24B or CRC16 generator.
module mz_tbm_gfmul (
    input  wire [ 1:0] mz_tbm_gfmul_sel_i,
    input  wire [23:0] mz_tbm_gfmul_a_i,
    input  wire [23:0] mz_tbm_gfmul_b_i,
    output reg  [23:0] mz_tbm_gfmul_p_o
);

`include "mz_defs.vh"

  localparam REM_W = 24;
  localparam PROD_W = 2 * REM_W - 1;

  // Row b of a reduction matrix: bit i is set when x^i mod g has bit b set.
  function [PROD_W-1:0] reduction_row;
    input [1:0] sel;
    input [4:0] bit_index;
    reg [REM_W-1:0] generator;
    reg [REM_W-1:0] power_mod;
    integer degree;
    integer power;
    begin
      case (sel)
        MZ_CRC_24A: begin
          generator = 24'h864CFB;
          degree    = 24;
        end
        MZ_CRC_24B: begin
          generator = 24'h800063;
          degree    = 24;
        end
        default: begin
          generator = 24'h001021;
          degree    = 16;
        end
      endcase
      reduction_row = {PROD_W{1'b0}};
      power_mod = {{(REM_W - 1) {1'b0}}, 1'b1};
      for (power = 0; power < PROD_W; power = power + 1) begin
        reduction_row[power] = power_mod[bit_index];
        if (power_mod[degree-1]) begin
          power_mod = (power_mod << 1) ^ generator;
        end else begin
          power_mod = power_mod << 1;
        end
        if (degree < REM_W) begin
          power_mod = power_mod & ~({REM_W{1'b1}} << degree);
        end
      end
    end
  endfunction

  // CARRY-LESS PRODUCT
  wire [PROD_W-1:0] product;

  genvar out_bit;
  genvar term;

  generate
    for (out_bit = 0; out_bit < PROD_W; out_bit = out_bit + 1) begin : g_product
      wire [REM_W-1:0] terms;
      for (term = 0; term < REM_W; term = term + 1) begin : g_term
        if (out_bit - term >= 0 && out_bit - term < REM_W) begin : g_in
          assign terms[term] = mz_tbm_gfmul_a_i[term] & mz_tbm_gfmul_b_i[out_bit-term];
        end else begin : g_out
          assign terms[term] = 1'b0;
        end
      end
      assign product[out_bit] = ^terms;
    end
  endgenerate

  // REDUCTION
  wire [REM_W-1:0] reduced_24a;
  wire [REM_W-1:0] reduced_24b;
  wire [REM_W-1:0] reduced_16;

  generate
    for (out_bit = 0; out_bit < REM_W; out_bit = out_bit + 1) begin : g_row
      localparam [PROD_W-1:0] ROW_24A = reduction_row(MZ_CRC_24A, out_bit[4:0]);
      localparam [PROD_W-1:0] ROW_24B = reduction_row(MZ_CRC_24B, out_bit[4:0]);
      localparam [PROD_W-1:0] ROW_16 = reduction_row(MZ_CRC_16, out_bit[4:0]);

      assign reduced_24a[out_bit] = ^(product & ROW_24A);
      assign reduced_24b[out_bit] = ^(product & ROW_24B);
      assign reduced_16[out_bit]  = ^(product & ROW_16);
    end
  endgenerate

  always @(*) begin
    case (mz_tbm_gfmul_sel_i)
      MZ_CRC_24A: mz_tbm_gfmul_p_o = reduced_24a;
      MZ_CRC_24B: mz_tbm_gfmul_p_o = reduced_24b;
      default: mz_tbm_gfmul_p_o = reduced_16;
    endcase
  end

endmodule
