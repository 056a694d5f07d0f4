// Ingress saturation and the ping-pong Qm transposer that writes runs of e-indices.
module mz_rrc_tps #(
    parameter LLR_W = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    // BEATS OF ONE BLOCK
    input  wire         mz_rrc_tps_beat_valid_i,
    output wire         mz_rrc_tps_beat_ready_o,
    input  wire [511:0] mz_rrc_tps_beat_data_i,
    input  wire         mz_rrc_tps_beat_last_i,
    input  wire [  3:0] mz_rrc_tps_qm_i,           // held for the whole block
    input  wire [ 15:0] mz_rrc_tps_row_len_i,      // E / Qm, held for the whole block
    // RUN WRITES INTO THE RECEIVE BUFFER
    output wire         mz_rrc_tps_wr_valid_o,
    output wire [ 14:0] mz_rrc_tps_wr_start_o,     // e-index of the run start
    output wire [ 63:0] mz_rrc_tps_wr_mask_o,      // RAM lanes written
    output wire [511:0] mz_rrc_tps_wr_data_o,      // run rotated onto RAM lanes
    output wire         mz_rrc_tps_done_o,         // with the last run of the block
    output wire         mz_rrc_tps_idle_o
);

  localparam ROWS = 8;
  localparam COLS = 64;
  localparam signed [7:0] LLR_MAX = (1 << (LLR_W - 1)) - 1;

  // SATURATION
  wire [511:0] beat_sat;

  genvar lane;
  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_sat
      wire signed [7:0] value = mz_rrc_tps_beat_data_i[lane*8+:8];
      assign beat_sat[lane*8+:8] = (value > LLR_MAX) ? LLR_MAX :
          (value < -LLR_MAX) ? -LLR_MAX : value;
    end
  endgenerate

  // QM DECODE
  wire qm_1 = (mz_rrc_tps_qm_i == 4'd1);
  wire qm_2 = (mz_rrc_tps_qm_i == 4'd2);
  wire qm_4 = (mz_rrc_tps_qm_i == 4'd4);
  wire qm_6 = (mz_rrc_tps_qm_i == 4'd6);
  wire qm_8 = (mz_rrc_tps_qm_i == 4'd8);
  wire [2:0] qm_top = mz_rrc_tps_qm_i[2:0] - 3'd1;  // Qm - 1, Qm 8 wraps to 7

  // FILL SIDE
  (* dont_touch = "true" *) reg       fill_half_q;
  (* dont_touch = "true" *) reg [2:0] fill_count_q;
  (* dont_touch = "true" *) reg [1:0] full_q;
  reg  [8:0] fill_group_q;
  reg  [1:0] half_last_q;
  reg  [8:0] half_group_q [0:1];

  wire       beat_fire = mz_rrc_tps_beat_valid_i && mz_rrc_tps_beat_ready_o;
  wire       group_end = beat_fire && (mz_rrc_tps_beat_last_i || (fill_count_q == qm_top));

  assign mz_rrc_tps_beat_ready_o = !full_q[fill_half_q];

  // ROW COPIES OF THE FILL STATE
  // Each transposer row runs its own copy of the fill half, full flags and beat count, so that the
  // write enables of its cells fan out inside the row. The copies and their sources are under
  // dont_touch because synthesis otherwise joins registers that are equal from reset on.
  (* dont_touch = "true" *) reg [  ROWS-1:0] row_half_q;
  (* dont_touch = "true" *) reg [2*ROWS-1:0] row_full_q;
  (* dont_touch = "true" *) reg [3*ROWS-1:0] row_count_q;

  // DRAIN SIDE
  reg         drain_half_q;
  reg  [ 2:0] drain_row_q;
  reg  [15:0] row_base_q;
  wire        drain_fire = full_q[drain_half_q];
  wire        drain_row_last = (drain_row_q == qm_top);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_half_q     <= 1'b0;
      fill_count_q    <= 3'd0;
      fill_group_q    <= 9'd0;
      full_q          <= 2'b00;
      half_last_q     <= 2'b00;
      half_group_q[0] <= 9'd0;
      half_group_q[1] <= 9'd0;
      drain_half_q    <= 1'b0;
      drain_row_q     <= 3'd0;
      row_base_q      <= 16'd0;
    end else begin
      if (beat_fire) begin
        fill_count_q <= group_end ? 3'd0 : fill_count_q + 3'd1;
      end
      if (group_end) begin
        fill_half_q                <= !fill_half_q;
        fill_group_q               <= mz_rrc_tps_beat_last_i ? 9'd0 : fill_group_q + 9'd1;
        half_last_q[fill_half_q]   <= mz_rrc_tps_beat_last_i;
        half_group_q[fill_half_q]  <= fill_group_q;
      end
      if (drain_fire) begin
        if (drain_row_last) begin
          drain_half_q <= !drain_half_q;
          drain_row_q  <= 3'd0;
          row_base_q   <= 16'd0;
        end else begin
          drain_row_q <= drain_row_q + 3'd1;
          row_base_q  <= row_base_q + mz_rrc_tps_row_len_i;
        end
      end
      // Fill sets only a half that is empty and drain clears only a full one, so they never meet.
      full_q <= (full_q | ({1'b0, group_end} << fill_half_q)) &
          ~({1'b0, drain_fire && drain_row_last} << drain_half_q);
    end
  end

  // TRANSPOSER CELLS
  // Row i, column j of a group holds f at group offset i + j Qm, which is beat (i + j Qm) / 64,
  // lane (i + j Qm) mod 64, so each cell picks one fixed lane per Qm.
  wire [ROWS*COLS*8-1:0] drain_rows;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire       row_half = row_half_q[row];
      wire [1:0] row_full = row_full_q[row*2+:2];
      wire [2:0] row_count = row_count_q[row*3+:3];
      wire       row_fire = mz_rrc_tps_beat_valid_i && !row_full[row_half];
      wire       row_end = row_fire && (mz_rrc_tps_beat_last_i || (row_count == qm_top));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_half_q[row]       <= 1'b0;
          row_full_q[row*2+:2]  <= 2'b00;
          row_count_q[row*3+:3] <= 3'd0;
        end else begin
          if (row_fire) begin
            row_count_q[row*3+:3] <= row_end ? 3'd0 : row_count + 3'd1;
          end
          if (row_end) begin
            row_half_q[row] <= !row_half;
          end
          row_full_q[row*2+:2] <= (row_full | ({1'b0, row_end} << row_half)) &
              ~({1'b0, drain_fire && drain_row_last} << drain_half_q);
        end
      end

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam integer M1 = row + col;
        localparam integer B1 = M1 / 64;
        localparam integer M2 = row + col * 2;
        localparam integer B2 = M2 / 64;
        localparam integer M4 = row + col * 4;
        localparam integer B4 = M4 / 64;
        localparam integer M6 = row + col * 6;
        localparam integer B6 = M6 / 64;
        localparam integer M8 = row + col * 8;
        localparam integer B8 = M8 / 64;
        reg  [7:0] cell_q[0:1];
        wire       hit_1 = (row < 1) && qm_1 && (row_count == B1[2:0]);
        wire       hit_2 = (row < 2) && qm_2 && (row_count == B2[2:0]);
        wire       hit_4 = (row < 4) && qm_4 && (row_count == B4[2:0]);
        wire       hit_6 = (row < 6) && qm_6 && (row_count == B6[2:0]);
        wire       hit_8 = (row < 8) && qm_8 && (row_count == B8[2:0]);

        always @(posedge clk) begin
          if (row_fire) begin
            if (hit_1) begin
              cell_q[row_half] <= beat_sat[(M1%64)*8+:8];
            end
            if (hit_2) begin
              cell_q[row_half] <= beat_sat[(M2%64)*8+:8];
            end
            if (hit_4) begin
              cell_q[row_half] <= beat_sat[(M4%64)*8+:8];
            end
            if (hit_6) begin
              cell_q[row_half] <= beat_sat[(M6%64)*8+:8];
            end
            if (hit_8) begin
              cell_q[row_half] <= beat_sat[(M8%64)*8+:8];
            end
          end
        end

        assign drain_rows[(row*COLS+col)*8+:8] = cell_q[drain_half_q];
      end
    end
  endgenerate

  // RUN SELECT
  wire [14:0] group_base = {half_group_q[drain_half_q], 6'd0};
  wire [15:0] remain = mz_rrc_tps_row_len_i - {1'b0, group_base};
  wire [ 6:0] run_len = (remain >= 16'd64) ? 7'd64 : remain[6:0];
  wire [14:0] run_start = row_base_q[14:0] + group_base;
  wire [63:0] run_mask;

  generate
    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_len
      assign run_mask[lane] = (lane < run_len);
    end
  endgenerate

  // ROTATION ONTO RAM LANES
  wire rot_done;
  wire rot_busy;

  mz_run_rot u_rot (
      .clk               (clk),
      .rst_n             (rst_n),
      .mz_run_rot_valid_i(drain_fire),
      .mz_run_rot_done_i (drain_fire && drain_row_last && half_last_q[drain_half_q]),
      .mz_run_rot_start_i(run_start),
      .mz_run_rot_mask_i (run_mask),
      .mz_run_rot_data_i (drain_rows[drain_row_q*512+:512]),
      .mz_run_rot_valid_o(mz_rrc_tps_wr_valid_o),
      .mz_run_rot_done_o (rot_done),
      .mz_run_rot_start_o(mz_rrc_tps_wr_start_o),
      .mz_run_rot_mask_o (mz_rrc_tps_wr_mask_o),
      .mz_run_rot_data_o (mz_rrc_tps_wr_data_o),
      .mz_run_rot_busy_o (rot_busy)
  );

  assign mz_rrc_tps_done_o = mz_rrc_tps_wr_valid_o && rot_done;
  assign mz_rrc_tps_idle_o = (full_q == 2'b00) && (fill_count_q == 3'd0) && !rot_busy;

endmodule
