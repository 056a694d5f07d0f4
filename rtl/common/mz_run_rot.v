// Two-stage pipelined rotation of a 64-lane run and its lane mask onto RAM lanes.
module mz_run_rot (
    input  wire         clk,
    input  wire         rst_n,
    // RUN IN LANE ORDER
    input  wire         mz_run_rot_valid_i,
    input  wire         mz_run_rot_done_i,   // carried along, not qualified by valid
    input  wire [ 14:0] mz_run_rot_start_i,  // e-index of the run start
    input  wire [ 63:0] mz_run_rot_mask_i,
    input  wire [511:0] mz_run_rot_data_i,
    // RUN ON RAM LANES, THREE CYCLES LATER
    output wire         mz_run_rot_valid_o,
    output wire         mz_run_rot_done_o,
    output wire [ 14:0] mz_run_rot_start_o,
    output wire [ 63:0] mz_run_rot_mask_o,   // lane j moved to RAM lane (start + j) mod 64
    output wire [511:0] mz_run_rot_data_o,
    output wire         mz_run_rot_busy_o    // a run in any stage
);

  localparam integer LANES = 64;
  localparam integer LANE_W = 9;  // data byte and mask bit
  localparam integer STAGES = 2;  // rotation stages, each between two registers
  localparam integer LEVELS = 3;  // shift levels per stage
  localparam integer WORD_W = LANES * LANE_W;

  genvar lane;
  genvar stage;
  genvar level;

  // LANE WORDS
  wire [WORD_W-1:0] run_in;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_in
      assign run_in[lane*LANE_W+:LANE_W] = {mz_run_rot_mask_i[lane], mz_run_rot_data_i[lane*8+:8]};
    end
  endgenerate

  // STAGE CONTROL
  reg [STAGES:0] valid_q;
  reg [STAGES:0] done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(STAGES + 1) {1'b0}};
      done_q  <= {(STAGES + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-1:0], mz_run_rot_valid_i};
      done_q  <= {done_q[STAGES-1:0], mz_run_rot_done_i};
    end
  end

  // STAGE REGISTERS AND ROTATION
  // Stage s takes the word of stage s - 1 through shift levels 3 (s - 1) to 3 s - 1.
  reg  [      14:0] start_q[0:STAGES];
  reg  [WORD_W-1:0] word_q [0:STAGES];
  wire [WORD_W-1:0] rotated[1:STAGES];

  always @(posedge clk) begin
    if (mz_run_rot_valid_i) begin
      start_q[0] <= mz_run_rot_start_i;
      word_q[0]  <= run_in;
    end
  end

  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      wire [WORD_W-1:0] shifted[0:LEVELS];

      assign shifted[0] = word_q[stage-1];

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer BIT = (stage - 1) * LEVELS + level;
        localparam integer SHIFT = 1 << BIT;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          localparam integer SOURCE = (lane - SHIFT + LANES) % LANES;
          assign shifted[level+1][lane*LANE_W+:LANE_W] = start_q[stage-1][BIT] ?
              shifted[level][SOURCE*LANE_W+:LANE_W] : shifted[level][lane*LANE_W+:LANE_W];
        end
      end

      assign rotated[stage] = shifted[LEVELS];

      always @(posedge clk) begin
        if (valid_q[stage-1]) begin
          start_q[stage] <= start_q[stage-1];
          word_q[stage]  <= rotated[stage];
        end
      end
    end
  endgenerate

  // OUTPUTS
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out
      assign mz_run_rot_mask_o[lane]      = word_q[STAGES][lane*LANE_W+8];
      assign mz_run_rot_data_o[lane*8+:8] = word_q[STAGES][lane*LANE_W+:8];
    end
  endgenerate

  assign mz_run_rot_valid_o = valid_q[STAGES];
  assign mz_run_rot_done_o  = done_q[STAGES];
  assign mz_run_rot_start_o = start_q[STAGES];
  assign mz_run_rot_busy_o  = |valid_q;

endmodule
