// Encoder shift lookup and reduction: the rotation of an op modulo Zc, four cycles after issue.
module mz_enc_shift (
    input wire clk,

    // CODE BLOCK
    input wire       mz_enc_shift_bg_i,   // 0 base graph 1, 1 base graph 2
    input wire [2:0] mz_enc_shift_set_i,  // lifting-size set
    input wire [8:0] mz_enc_shift_zc_i,

    // OPS
    input  wire [8:0] mz_enc_shift_edge_s0_i,
    input  wire       mz_enc_shift_no_shift_s0_i,
    input  wire       mz_enc_shift_negate_s0_i,
    output reg  [8:0] mz_enc_shift_amount_s4_o    // 0 to Zc - 1
);

  `include "mz_bg_table.vh"

  // SHIFT LOOKUP
  // The tables are padded to every index the edge and set can form.
  localparam integer SHIFT_ENTRIES = 4096;
  localparam [SHIFT_ENTRIES*9-1:0] BG1_SHIFTS = {
    {(SHIFT_ENTRIES - MZ_BG1_EDGES * 8) {9'd0}}, MZ_BG1_EDGE_SHIFT
  };
  localparam [SHIFT_ENTRIES*9-1:0] BG2_SHIFTS = {
    {(SHIFT_ENTRIES - MZ_BG2_EDGES * 8) {9'd0}}, MZ_BG2_EDGE_SHIFT
  };
  wire    [11:0] shift_index = {mz_enc_shift_edge_s0_i, mz_enc_shift_set_i};
  wire    [ 8:0] table_shift = mz_enc_shift_bg_i ? BG2_SHIFTS[shift_index*9+:9] :
      BG1_SHIFTS[shift_index*9+:9];
  reg     [ 8:0] shift_s1_q;
  reg            negate_q     [1:4];
  integer        stage;

  always @(posedge clk) begin
    shift_s1_q  <= mz_enc_shift_no_shift_s0_i ? 9'd0 : table_shift;
    negate_q[1] <= mz_enc_shift_negate_s0_i;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      negate_q[stage] <= negate_q[stage-1];
    end
  end

  // SHIFT REDUCTION
  // V mod Zc by conditional subtraction of Zc << k for k = 7 down to 0, three steps a stage.
  function [8:0] reduce;
    input [8:0] value;
    input [8:0] modulus;
    input integer step;
    reg [16:0] divisor;
    begin
      divisor = {8'd0, modulus} << step;
      reduce  = ({8'd0, value} >= divisor) ? value - divisor[8:0] : value;
    end
  endfunction

  wire [8:0] zc = mz_enc_shift_zc_i;
  reg  [8:0] shift_s2_q;
  reg  [8:0] shift_s3_q;

  always @(posedge clk) begin
    shift_s2_q <= reduce(reduce(reduce(shift_s1_q, zc, 7), zc, 6), zc, 5);
    shift_s3_q <= reduce(reduce(reduce(shift_s2_q, zc, 4), zc, 3), zc, 2);
  end

  // NEGATION
  wire [8:0] shift_mod = reduce(reduce(shift_s3_q, zc, 1), zc, 0);

  always @(posedge clk) begin
    mz_enc_shift_amount_s4_o <= (negate_q[3] && (shift_mod != 9'd0)) ? zc - shift_mod : shift_mod;
  end

endmodule
