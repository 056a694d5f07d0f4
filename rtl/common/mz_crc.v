// Parallel CRC24A, CRC24B and CRC16 over 128-bit beats of 1 to 128 bits.
module mz_crc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         valid,
    input  wire [  1:0] poly_sel,
    input  wire [127:0] data,
    input  wire [  7:0] nbits,     // 1 to 128, data[0] first
    output wire [ 23:0] crc
);

  localparam BEAT = 128;
  localparam NBITS_WIDTH = 8;
  localparam CRC_WIDTH = 24;
  localparam CRC16_WIDTH = 16;
  localparam SPAN = BEAT + CRC_WIDTH;  // coefficients of the beat polynomial

  `include "mz_defs.vh"

  // The beat is the polynomial R(x)x^n + D(x)x^24, where R is the remainder so far and D holds the
  // n message bits. Both terms are built at n = 128 and shifted down by 128 - n, so one constant
  // matrix per generator reduces every beat length. CRC16 is carried at the top of the 24-bit frame
  // and its matrix takes out the extra x^8.
  function [SPAN-1:0] reduction_row;
    input [1:0] sel;
    input [4:0] bit_index;
    reg [CRC_WIDTH-1:0] generator;
    reg [CRC_WIDTH-1:0] power_mod;
    integer degree;
    integer first_power;
    integer power;
    begin
      case (sel)
        MZ_CRC_24A: begin
          generator   = 24'h864CFB;
          degree      = 24;
          first_power = 0;
        end
        MZ_CRC_24B: begin
          generator   = 24'h800063;
          degree      = 24;
          first_power = 0;
        end
        default: begin
          generator   = 24'h001021;
          degree      = 16;
          first_power = 8;
        end
      endcase
      reduction_row = {SPAN{1'b0}};
      power_mod = {{(CRC_WIDTH - 1) {1'b0}}, 1'b1};
      for (power = first_power; power < SPAN; power = power + 1) begin
        reduction_row[power] = power_mod[bit_index];
        if (power_mod[degree-1]) begin
          power_mod = (power_mod << 1) ^ generator;
        end else begin
          power_mod = power_mod << 1;
        end
        if (degree < CRC_WIDTH) begin
          power_mod = power_mod & ~({CRC_WIDTH{1'b1}} << degree);
        end
      end
    end
  endfunction

  // BEAT POLYNOMIAL
  // A beat with clear starts a new message. Only the remainder term is in the loop, so the data
  // term can move a stage earlier if timing needs it.
  reg [CRC_WIDTH-1:0] crc_q;
  wire [CRC_WIDTH-1:0] remainder = clear ? {CRC_WIDTH{1'b0}} : crc_q;
  wire [CRC_WIDTH-1:0] remainder_frame = (poly_sel == MZ_CRC_16) ?
      {remainder[CRC16_WIDTH-1:0], {(CRC_WIDTH - CRC16_WIDTH) {1'b0}}} : remainder;
  wire [BEAT-1:0] data_mask = ~({BEAT{1'b1}} << nbits);
  wire [BEAT-1:0] data_kept = data & data_mask;
  wire [BEAT-1:0] data_poly;
  wire [SPAN-1:0] beat_full;
  wire [SPAN-1:0] beat_poly;

  genvar index;

  generate
    for (index = 0; index < BEAT; index = index + 1) begin : g_reverse
      assign data_poly[BEAT-1-index] = data_kept[index];
    end
  endgenerate

  assign beat_full = {
    data_poly ^ {remainder_frame, {(BEAT - CRC_WIDTH) {1'b0}}}, {CRC_WIDTH{1'b0}}
  };
  // The shift of 128 - n is taken as one fixed step and the complement of the low bits of n, with
  // n = 128 passed straight, so that the count drives the shifter without a subtractor.
  assign beat_poly = nbits[NBITS_WIDTH-1] ? beat_full : (beat_full >> 1) >> ~nbits[NBITS_WIDTH-2:0];

  // REDUCTION
  wire [CRC_WIDTH-1:0] next_24a;
  wire [CRC_WIDTH-1:0] next_24b;
  wire [CRC_WIDTH-1:0] next_16;

  generate
    for (index = 0; index < CRC_WIDTH; index = index + 1) begin : g_row
      localparam [SPAN-1:0] ROW_24A = reduction_row(MZ_CRC_24A, index);
      localparam [SPAN-1:0] ROW_24B = reduction_row(MZ_CRC_24B, index);
      localparam [SPAN-1:0] ROW_16 = reduction_row(MZ_CRC_16, index);

      assign next_24a[index] = ^(beat_poly & ROW_24A);
      assign next_24b[index] = ^(beat_poly & ROW_24B);
      assign next_16[index]  = ^(beat_poly & ROW_16);
    end
  endgenerate

  // REMAINDER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= {CRC_WIDTH{1'b0}};
    end else if (valid) begin
      case (poly_sel)
        MZ_CRC_24A: crc_q <= next_24a;
        MZ_CRC_24B: crc_q <= next_24b;
        MZ_CRC_16: crc_q <= next_16;
        default: crc_q <= crc_q;  // reserved code
      endcase
    end else if (clear) begin
      crc_q <= {CRC_WIDTH{1'b0}};
    end
  end

  assign crc = crc_q;

endmodule
