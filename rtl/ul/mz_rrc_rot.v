// Lane rotator over a range of shift levels, one pipeline slice of a barrel rotator.
module mz_rrc_rot #(
    parameter LANE_W = 8,
    parameter LANES = 64,
    parameter LEVEL_LO = 0,  // first shift level done here (shift 2^LEVEL_LO)
    parameter LEVEL_HI = 2,  // last shift level done here
    parameter LEFT = 1  // 1: lane j moves to j + amount, 0: lane j + amount moves to j
) (
    input  wire [LANES*LANE_W-1:0] mz_rrc_rot_data_i,
    input  wire [             5:0] mz_rrc_rot_amount_i,
    output wire [LANES*LANE_W-1:0] mz_rrc_rot_data_o
);

  localparam LEVELS = LEVEL_HI - LEVEL_LO + 1;

  wire [LANES*LANE_W-1:0] stage[0:LEVELS];

  assign stage[0] = mz_rrc_rot_data_i;

  genvar level;
  genvar lane;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer SHIFT = 1 << (LEVEL_LO + level);
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SOURCE = LEFT ? (lane - SHIFT + LANES) % LANES : (lane + SHIFT) % LANES;
        assign stage[level+1][lane*LANE_W+:LANE_W] = mz_rrc_rot_amount_i[LEVEL_LO+level] ?
            stage[level][SOURCE*LANE_W+:LANE_W] : stage[level][lane*LANE_W+:LANE_W];
      end
    end
  endgenerate

  assign mz_rrc_rot_data_o = stage[LEVELS];

endmodule
