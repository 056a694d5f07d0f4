// Column packing of decoder values into a pool buffer in the lane layout.
module mz_rrc_pack #(
    parameter LANES = 384,
    parameter HARQ_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // DECODER VALUES, ONE CHUNK OF 64 POSITIONS FROM CODEWORD BIT 2 Zc ON
    input  wire                      mz_rrc_pack_in_valid_i,
    output wire                      mz_rrc_pack_in_ready_o,
    input  wire [   64*HARQ_W-1:0]   mz_rrc_pack_in_data_i,
    input  wire                      mz_rrc_pack_in_first_i,  // first chunk of a walk
    input  wire                      mz_rrc_pack_in_last_i,   // last chunk of a walk
    input  wire                      mz_rrc_pack_in_final_i,  // with last: no further walk
    input  wire [               2:0] mz_rrc_pack_in_buf_i,
    input  wire [               8:0] mz_rrc_pack_in_zc_i,
    input  wire                      mz_rrc_pack_in_bg_i,
    // POOL BUFFER WRITES
    output reg                       mz_rrc_pack_wr_en_o,
    output reg  [               2:0] mz_rrc_pack_wr_buf_o,
    output reg  [               8:0] mz_rrc_pack_wr_addr_o,
    output reg  [LANES*HARQ_W-1:0]   mz_rrc_pack_wr_data_o,
    output reg                       mz_rrc_pack_done_valid_o,
    output reg  [               2:0] mz_rrc_pack_done_buf_o,
    output wire                      mz_rrc_pack_idle_o
);

  localparam MAX_ZC = 384;
  localparam integer ONE_PASS = LANES;
  localparam integer TWO_PASSES = 2 * LANES;
  localparam [6:0] COLS_BG1 = 7'd68;
  localparam [6:0] COLS_BG2 = 7'd52;

  // WRITER STATE
  reg        wr_busy_q;
  reg  [6:0] wr_col_q;
  reg  [1:0] wr_word_q;
  reg        wr_final_q;
  reg  [6:0] done_cols_q;  // columns below this are assembled
  reg  [6:0] cols_q;
  reg  [1:0] plog_q;  // log2 P
  reg  [8:0] zc_lanes_q;  // Zc / P
  reg  [2:0] buf_q;

  // PLACEMENT STATE
  // Lane j of the current chunk lands at position offset + j of column col. The offset is negative
  // when the chunk began in a column already finished.
  reg        [ 6:0] col_q;
  reg signed [10:0] offset_q;
  reg               partial_q;  // the chunk at the input is partly placed

  wire              walk_first = mz_rrc_pack_in_first_i && !partial_q;

  wire signed [10:0] zc = {2'b00, mz_rrc_pack_in_zc_i};
  wire signed [10:0] two_zc = {1'b0, mz_rrc_pack_in_zc_i, 1'b0};
  wire        [ 6:0] cols = mz_rrc_pack_in_bg_i ? COLS_BG2 : COLS_BG1;
  wire        [ 6:0] cur_col = walk_first ? 7'd2 : col_q;
  wire signed [10:0] cur_offset = walk_first ? 11'sd0 : offset_q;
  wire signed [10:0] offset_end = cur_offset + 11'sd64;
  wire        [ 6:0] next_col = cur_col + 7'd1;
  wire        [ 6:0] after_col = cur_col + 7'd2;

  wire touch_a = (cur_col < cols);
  wire touch_b = (offset_end > zc) && (next_col < cols);
  wire done_a = touch_a && (offset_end >= zc);
  wire done_b = touch_b && (offset_end >= two_zc);
  wire consumed = (offset_end <= two_zc) || (after_col >= cols);

  // A column may fill its slot once the writer has finished the column two before it.
  wire [6:0] wr_col_next = wr_col_q + 7'd1;
  wire free_a = (cur_col < 7'd4) || (wr_col_next >= cur_col);
  wire free_b = (next_col < 7'd4) || (wr_col_next >= next_col);
  wire writer_ok = !walk_first || !wr_busy_q;

  wire place_fire = mz_rrc_pack_in_valid_i && writer_ok && (!touch_a || free_a) &&
      (!touch_b || free_b);

  assign mz_rrc_pack_in_ready_o = place_fire && consumed;

  // Placement windows of the two columns
  wire signed [10:0] hi_a = (offset_end < zc) ? offset_end : zc;
  wire signed [10:0] lo_a = (cur_offset < 0) ? 11'sd0 : cur_offset;
  wire signed [10:0] end_b = offset_end - zc;
  wire signed [10:0] hi_b = (end_b < zc) ? end_b : zc;
  wire signed [10:0] shift_b = cur_offset - zc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= 1'b0;
    end else if (place_fire) begin
      partial_q <= !consumed;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q    <= 7'd2;
      offset_q <= 11'sd0;
    end else if (place_fire) begin
      if (offset_end < zc) begin
        col_q    <= cur_col;
        offset_q <= offset_end;
      end else if (offset_end < two_zc) begin
        col_q    <= next_col;
        offset_q <= offset_end - zc;
      end else if (consumed) begin
        col_q    <= after_col;
        offset_q <= offset_end - two_zc;
      end else begin
        col_q    <= after_col;
        offset_q <= cur_offset - two_zc;
      end
    end
  end

  // ROTATION PIPELINE
  reg                   p2_valid_q;
  reg [64*HARQ_W-1:0]   p2_data_q;
  reg [            5:0] p2_shift_a_q;
  reg [            5:0] p2_shift_b_q;
  reg [            8:0] p2_lo_a_q;
  reg [            8:0] p2_hi_a_q;
  reg [            8:0] p2_hi_b_q;
  reg                   p2_touch_a_q;
  reg                   p2_touch_b_q;
  reg                   p2_slot_a_q;
  reg [            1:0] p2_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= place_fire;
    end
  end

  always @(posedge clk) begin
    if (place_fire) begin
      p2_data_q    <= mz_rrc_pack_in_data_i;
      p2_shift_a_q <= cur_offset[5:0];
      p2_shift_b_q <= shift_b[5:0];
      p2_lo_a_q    <= lo_a[8:0];
      p2_hi_a_q    <= hi_a[8:0];
      p2_hi_b_q    <= touch_b ? hi_b[8:0] : 9'd0;
      p2_touch_a_q <= touch_a;
      p2_touch_b_q <= touch_b;
      p2_slot_a_q  <= cur_col[0];
      p2_done_q    <= {1'b0, done_a} + {1'b0, done_b};
    end
  end

  wire [64*HARQ_W-1:0] rot_a_lo;
  wire [64*HARQ_W-1:0] rot_b_lo;

  mz_rrc_rot #(
      .LANE_W  (HARQ_W),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (1)
  ) u_rot_a_lo (
      .mz_rrc_rot_data_i  (p2_data_q),
      .mz_rrc_rot_amount_i(p2_shift_a_q),
      .mz_rrc_rot_data_o  (rot_a_lo)
  );

  mz_rrc_rot #(
      .LANE_W  (HARQ_W),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (1)
  ) u_rot_b_lo (
      .mz_rrc_rot_data_i  (p2_data_q),
      .mz_rrc_rot_amount_i(p2_shift_b_q),
      .mz_rrc_rot_data_o  (rot_b_lo)
  );

  reg                   p3_valid_q;
  reg [64*HARQ_W-1:0]   p3_data_a_q;
  reg [64*HARQ_W-1:0]   p3_data_b_q;
  reg [            5:0] p3_shift_a_q;
  reg [            5:0] p3_shift_b_q;
  reg [            8:0] p3_lo_a_q;
  reg [            8:0] p3_hi_a_q;
  reg [            8:0] p3_hi_b_q;
  reg                   p3_touch_a_q;
  reg                   p3_touch_b_q;
  reg                   p3_slot_a_q;
  reg [            1:0] p3_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_q) begin
      p3_data_a_q  <= rot_a_lo;
      p3_data_b_q  <= rot_b_lo;
      p3_shift_a_q <= p2_shift_a_q;
      p3_shift_b_q <= p2_shift_b_q;
      p3_lo_a_q    <= p2_lo_a_q;
      p3_hi_a_q    <= p2_hi_a_q;
      p3_hi_b_q    <= p2_hi_b_q;
      p3_touch_a_q <= p2_touch_a_q;
      p3_touch_b_q <= p2_touch_b_q;
      p3_slot_a_q  <= p2_slot_a_q;
      p3_done_q    <= p2_done_q;
    end
  end

  wire [64*HARQ_W-1:0] rot_a;
  wire [64*HARQ_W-1:0] rot_b;

  mz_rrc_rot #(
      .LANE_W  (HARQ_W),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (1)
  ) u_rot_a_hi (
      .mz_rrc_rot_data_i  (p3_data_a_q),
      .mz_rrc_rot_amount_i(p3_shift_a_q),
      .mz_rrc_rot_data_o  (rot_a)
  );

  mz_rrc_rot #(
      .LANE_W  (HARQ_W),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (1)
  ) u_rot_b_hi (
      .mz_rrc_rot_data_i  (p3_data_b_q),
      .mz_rrc_rot_amount_i(p3_shift_b_q),
      .mz_rrc_rot_data_o  (rot_b)
  );

  reg                   p4_valid_q;
  reg [64*HARQ_W-1:0]   p4_data_a_q;
  reg [64*HARQ_W-1:0]   p4_data_b_q;
  reg [            8:0] p4_lo_a_q;
  reg [            8:0] p4_hi_a_q;
  reg [            8:0] p4_hi_b_q;
  reg                   p4_touch_a_q;
  reg                   p4_touch_b_q;
  reg                   p4_slot_a_q;
  reg [            1:0] p4_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q   <= 1'b0;
      p4_touch_a_q <= 1'b0;
      p4_touch_b_q <= 1'b0;
    end else begin
      p4_valid_q   <= p3_valid_q;
      p4_touch_a_q <= p3_valid_q && p3_touch_a_q;
      p4_touch_b_q <= p3_valid_q && p3_touch_b_q;
    end
  end

  always @(posedge clk) begin
    if (p3_valid_q) begin
      p4_data_a_q <= rot_a;
      p4_data_b_q <= rot_b;
      p4_lo_a_q   <= p3_lo_a_q;
      p4_hi_a_q   <= p3_hi_a_q;
      p4_hi_b_q   <= p3_hi_b_q;
      p4_slot_a_q <= p3_slot_a_q;
      p4_done_q   <= p3_done_q;
    end
  end

  // COLUMN SLOTS
  // Two slots hold columns in turn (column c in slot c mod 2). Every position below Zc of a data
  // column is placed by some chunk, so a slot needs no clearing between columns.
  wire [MAX_ZC*HARQ_W-1:0] slot_data[0:1];

  genvar slot;
  genvar pos;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      for (pos = 0; pos < MAX_ZC; pos = pos + 1) begin : g_pos
        reg [HARQ_W-1:0] value_q;
        wire in_a = p4_touch_a_q && (p4_slot_a_q == slot) && (pos >= p4_lo_a_q) &&
            (pos < p4_hi_a_q);
        wire in_b = p4_touch_b_q && (p4_slot_a_q != slot) && (pos < p4_hi_b_q);

        always @(posedge clk) begin
          if (in_a) begin
            value_q <= p4_data_a_q[(pos%64)*HARQ_W+:HARQ_W];
          end else if (in_b) begin
            value_q <= p4_data_b_q[(pos%64)*HARQ_W+:HARQ_W];
          end
        end

        assign slot_data[slot][pos*HARQ_W+:HARQ_W] = value_q;
      end
    end
  endgenerate

  // WRITER
  wire [1:0] last_word = (plog_q == 2'd0) ? 2'd0 : (plog_q == 2'd1) ? 2'd1 : 2'd3;
  wire wr_zero = (wr_col_q < 7'd2);
  wire wr_fire = wr_busy_q && (wr_zero || (wr_col_q < done_cols_q));
  wire wr_col_end = (wr_word_q == last_word);
  wire wr_block_end = wr_col_end && (wr_col_q == cols_q - 7'd1);
  wire first_fire = place_fire && walk_first;
  wire [MAX_ZC*HARQ_W-1:0] slot_now = slot_data[wr_col_q[0]];
  wire [LANES*HARQ_W-1:0] word_data;

  // The word of lane i holds position i P + p.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      wire [HARQ_W-1:0] from_p1;
      wire [HARQ_W-1:0] from_p2;
      wire [HARQ_W-1:0] from_p4;
      if (lane < MAX_ZC) begin : g_p1
        assign from_p1 = slot_now[lane*HARQ_W+:HARQ_W];
      end else begin : g_p1_none
        assign from_p1 = {HARQ_W{1'b0}};
      end
      if (2 * lane + 1 < MAX_ZC) begin : g_p2
        assign from_p2 = wr_word_q[0] ? slot_now[(2*lane+1)*HARQ_W+:HARQ_W] :
            slot_now[(2*lane)*HARQ_W+:HARQ_W];
      end else begin : g_p2_none
        assign from_p2 = {HARQ_W{1'b0}};
      end
      if (4 * lane + 3 < MAX_ZC) begin : g_p4
        assign from_p4 = (wr_word_q == 2'd0) ? slot_now[(4*lane)*HARQ_W+:HARQ_W] :
            (wr_word_q == 2'd1) ? slot_now[(4*lane+1)*HARQ_W+:HARQ_W] :
            (wr_word_q == 2'd2) ? slot_now[(4*lane+2)*HARQ_W+:HARQ_W] :
            slot_now[(4*lane+3)*HARQ_W+:HARQ_W];
      end else begin : g_p4_none
        assign from_p4 = {HARQ_W{1'b0}};
      end
      assign word_data[lane*HARQ_W+:HARQ_W] = (wr_zero || (lane >= zc_lanes_q)) ?
          {HARQ_W{1'b0}} : (plog_q == 2'd0) ? from_p1 : (plog_q == 2'd1) ? from_p2 : from_p4;
    end
  endgenerate

  wire [1:0] in_plog = ({1'b0, mz_rrc_pack_in_zc_i} <= ONE_PASS[9:0]) ? 2'd0 :
      ({1'b0, mz_rrc_pack_in_zc_i} <= TWO_PASSES[9:0]) ? 2'd1 : 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q   <= 1'b0;
      wr_col_q    <= 7'd0;
      wr_word_q   <= 2'd0;
      wr_final_q  <= 1'b0;
      done_cols_q <= 7'd2;
      cols_q      <= COLS_BG1;
      plog_q      <= 2'd0;
      zc_lanes_q  <= 9'd0;
      buf_q       <= 3'd0;
    end else begin
      if (first_fire) begin
        wr_busy_q   <= 1'b1;
        wr_col_q    <= 7'd0;
        wr_word_q   <= 2'd0;
        wr_final_q  <= 1'b0;
        done_cols_q <= 7'd2;
        cols_q      <= cols;
        plog_q      <= in_plog;
        zc_lanes_q  <= mz_rrc_pack_in_zc_i >> in_plog;
        buf_q       <= mz_rrc_pack_in_buf_i;
      end else begin
        if (wr_fire) begin
          wr_word_q <= wr_col_end ? 2'd0 : wr_word_q + 2'd1;
          if (wr_col_end) begin
            wr_col_q <= wr_col_q + 7'd1;
          end
          if (wr_block_end) begin
            wr_busy_q <= 1'b0;
          end
        end
        if (p4_valid_q) begin
          done_cols_q <= done_cols_q + {5'd0, p4_done_q};
        end
      end
      if (mz_rrc_pack_in_ready_o && mz_rrc_pack_in_last_i) begin
        wr_final_q <= mz_rrc_pack_in_final_i;
      end
    end
  end

  // WRITE PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_rrc_pack_wr_en_o      <= 1'b0;
      mz_rrc_pack_done_valid_o <= 1'b0;
    end else begin
      mz_rrc_pack_wr_en_o      <= wr_fire;
      mz_rrc_pack_done_valid_o <= wr_fire && wr_block_end && wr_final_q;
    end
  end

  always @(posedge clk) begin
    if (wr_fire) begin
      mz_rrc_pack_wr_buf_o   <= buf_q;
      mz_rrc_pack_wr_addr_o  <= {2'b00, wr_col_q} << plog_q | {7'd0, wr_word_q};
      mz_rrc_pack_wr_data_o  <= word_data;
      mz_rrc_pack_done_buf_o <= buf_q;
    end
  end

  wire unused = (|shift_b[10:6]) | (|lo_a[10:9]) | (|hi_a[10:9]) | (|hi_b[10:9]);

  assign mz_rrc_pack_idle_o = !wr_busy_q && !p2_valid_q && !p3_valid_q && !p4_valid_q &&
      !mz_rrc_pack_wr_en_o;

endmodule
