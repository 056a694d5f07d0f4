// Cyclic rotation of a word within a window of lanes, as two barrel shifts over two pipeline stages.
module mz_dec_shifter #(
    parameter integer LANES = 384,
    parameter integer WIDTH = 10,
    parameter integer SH_W = $clog2(LANES + 1),  // derived, never overridden
    parameter integer SPLIT = 4  // amount bits below SPLIT are applied in the second stage
) (
    input  wire                   clk,
    input  wire [LANES*WIDTH-1:0] mz_dec_shifter_data_s1_i,   // lanes at or above the window are ignored
    input  wire [      LANES-1:0] mz_dec_shifter_window_i,
    input  wire [       SH_W-1:0] mz_dec_shifter_right_s1_i,  // lane i takes lane i + right
    input  wire [       SH_W-1:0] mz_dec_shifter_left_s1_i,   // lane i takes lane i - left, left = window - right
    output wire [LANES*WIDTH-1:0] mz_dec_shifter_data_s3_o
);

  localparam integer WORD_W = LANES * WIDTH;

  genvar level;
  genvar lane;

  // WINDOW MASK
  wire [WORD_W-1:0] masked;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      assign masked[lane*WIDTH+:WIDTH] = mz_dec_shifter_data_s1_i[lane*WIDTH+:WIDTH] & {WIDTH{mz_dec_shifter_window_i[lane]}};
    end
  endgenerate

  // STAGE 1, HIGH AMOUNT BITS
  wire [WORD_W-1:0] right_high[SPLIT:SH_W];
  wire [WORD_W-1:0] left_high [SPLIT:SH_W];

  assign right_high[SH_W] = masked;
  assign left_high[SH_W]  = masked;

  generate
    for (level = SPLIT; level < SH_W; level = level + 1) begin : g_high
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (lane + (1 << level) < LANES) begin : g_right
          assign right_high[level][lane*WIDTH+:WIDTH] = mz_dec_shifter_right_s1_i[level] ?
              right_high[level+1][(lane+(1<<level))*WIDTH+:WIDTH] :
              right_high[level+1][lane*WIDTH+:WIDTH];
        end else begin : g_right_edge
          assign right_high[level][lane*WIDTH+:WIDTH] = mz_dec_shifter_right_s1_i[level] ?
              {WIDTH{1'b0}} : right_high[level+1][lane*WIDTH+:WIDTH];
        end
        if (lane >= (1 << level)) begin : g_left
          assign left_high[level][lane*WIDTH+:WIDTH] = mz_dec_shifter_left_s1_i[level] ?
              left_high[level+1][(lane-(1<<level))*WIDTH+:WIDTH] :
              left_high[level+1][lane*WIDTH+:WIDTH];
        end else begin : g_left_edge
          assign left_high[level][lane*WIDTH+:WIDTH] = mz_dec_shifter_left_s1_i[level] ?
              {WIDTH{1'b0}} : left_high[level+1][lane*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  reg [WORD_W-1:0] right_s2_q;
  reg [WORD_W-1:0] left_s2_q;
  reg [ SPLIT-1:0] right_low_s2_q;
  reg [ SPLIT-1:0] left_low_s2_q;

  always @(posedge clk) begin
    right_s2_q     <= right_high[SPLIT];
    left_s2_q      <= left_high[SPLIT];
    right_low_s2_q <= mz_dec_shifter_right_s1_i[SPLIT-1:0];
    left_low_s2_q  <= mz_dec_shifter_left_s1_i[SPLIT-1:0];
  end

  // STAGE 2, LOW AMOUNT BITS
  wire [WORD_W-1:0] right_low[0:SPLIT];
  wire [WORD_W-1:0] left_low [0:SPLIT];

  assign right_low[SPLIT] = right_s2_q;
  assign left_low[SPLIT]  = left_s2_q;

  generate
    for (level = 0; level < SPLIT; level = level + 1) begin : g_low
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (lane + (1 << level) < LANES) begin : g_right
          assign right_low[level][lane*WIDTH+:WIDTH] = right_low_s2_q[level] ?
              right_low[level+1][(lane+(1<<level))*WIDTH+:WIDTH] :
              right_low[level+1][lane*WIDTH+:WIDTH];
        end else begin : g_right_edge
          assign right_low[level][lane*WIDTH+:WIDTH] = right_low_s2_q[level] ?
              {WIDTH{1'b0}} : right_low[level+1][lane*WIDTH+:WIDTH];
        end
        if (lane >= (1 << level)) begin : g_left
          assign left_low[level][lane*WIDTH+:WIDTH] = left_low_s2_q[level] ?
              left_low[level+1][(lane-(1<<level))*WIDTH+:WIDTH] :
              left_low[level+1][lane*WIDTH+:WIDTH];
        end else begin : g_left_edge
          assign left_low[level][lane*WIDTH+:WIDTH] = left_low_s2_q[level] ?
              {WIDTH{1'b0}} : left_low[level+1][lane*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  reg [WORD_W-1:0] data_s3_q;

  always @(posedge clk) begin
    data_s3_q <= right_low[0] | left_low[0];
  end

  assign mz_dec_shifter_data_s3_o = data_s3_q;

endmodule
