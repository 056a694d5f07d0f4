// Cyclic rotation of 1-bit lanes within a window of lanes, over two pipeline stages.
module mz_enc_rot #(
    parameter integer LANES = 384,
    parameter integer AMOUNT_W = 9  // holds 0 to LANES
) (
    input  wire                clk,
    input  wire [   LANES-1:0] mz_enc_rot_data_s1_i,    // lanes at or above the window are ignored
    input  wire [AMOUNT_W-1:0] mz_enc_rot_width_s1_i,   // window, 1 to LANES lanes
    input  wire [AMOUNT_W-1:0] mz_enc_rot_amount_s1_i,  // 0 to width: lane i takes lane (i + amount) mod width
    output wire [   LANES-1:0] mz_enc_rot_data_s3_o     // lanes at or above the window are zero
);

  localparam integer SPLIT = 4;  // amount bits below SPLIT are applied in the second stage

  // WINDOW
  wire [LANES-1:0] window_s1 = ~({LANES{1'b1}} << mz_enc_rot_width_s1_i);
  wire [LANES-1:0] masked_s1 = mz_enc_rot_data_s1_i & window_s1;
  wire [AMOUNT_W-1:0] back_s1 = mz_enc_rot_width_s1_i - mz_enc_rot_amount_s1_i;

  // STAGE 1, HIGH AMOUNT BITS
  // The forward part brings lane i + amount down to lane i, and the wrapped part brings lane
  // i - (width - amount) up. Their union is the rotation inside the window.
  wire [AMOUNT_W-1:0] forward_high_s1 = {mz_enc_rot_amount_s1_i[AMOUNT_W-1:SPLIT], {SPLIT{1'b0}}};
  wire [AMOUNT_W-1:0] back_high_s1 = {back_s1[AMOUNT_W-1:SPLIT], {SPLIT{1'b0}}};

  reg  [   LANES-1:0] forward_s2_q;
  reg  [   LANES-1:0] back_s2_q;
  reg  [   SPLIT-1:0] forward_low_s2_q;
  reg  [   SPLIT-1:0] back_low_s2_q;
  reg  [   LANES-1:0] window_s2_q;

  always @(posedge clk) begin
    forward_s2_q     <= masked_s1 >> forward_high_s1;
    back_s2_q        <= masked_s1 << back_high_s1;
    forward_low_s2_q <= mz_enc_rot_amount_s1_i[SPLIT-1:0];
    back_low_s2_q    <= back_s1[SPLIT-1:0];
    window_s2_q      <= window_s1;
  end

  // STAGE 2, LOW AMOUNT BITS
  reg [LANES-1:0] data_s3_q;

  always @(posedge clk) begin
    data_s3_q <= ((forward_s2_q >> forward_low_s2_q) | (back_s2_q << back_low_s2_q)) & window_s2_q;
  end

  assign mz_enc_rot_data_s3_o = data_s3_q;

endmodule
