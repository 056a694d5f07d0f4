// Drain of a transmit buffer through the ping-pong Qm transposer into beats in ingress order.
module mz_sor_tps (
    input  wire         clk,
    input  wire         rst_n,
    // BLOCK
    input  wire         mz_sor_tps_start_i,
    input  wire [ 15:0] mz_sor_tps_row_len_i,   // E / Qm
    input  wire [  3:0] mz_sor_tps_qm_i,
    input  wire [  5:0] mz_sor_tps_offset_i,    // soft-output address modulo 64
    output wire         mz_sor_tps_rd_done_o,   // with the last read of the block
    output wire         mz_sor_tps_rd_idle_o,
    // TRANSMIT BUFFER READ
    output wire         mz_sor_tps_rd_en_o,
    output wire [ 14:0] mz_sor_tps_rd_start_o,
    input  wire [511:0] mz_sor_tps_rd_data_i,   // the cycle after the read
    // BEATS IN INGRESS ORDER
    output wire         mz_sor_tps_beat_valid_o,
    input  wire         mz_sor_tps_beat_ready_i,
    output wire [511:0] mz_sor_tps_beat_data_o,
    output wire [  6:0] mz_sor_tps_beat_count_o,  // bytes from lane 0, 1 to 64
    output wire         mz_sor_tps_beat_last_o,   // last beat of the block
    output wire [  5:0] mz_sor_tps_beat_offset_o,
    output wire         mz_sor_tps_idle_o
);

  localparam ROWS = 8;
  localparam COLS = 64;
  localparam FIFO_DEPTH = 4;  // covers the read, rotate and pop round trip
  localparam SIDE_W = 19;  // group end, block last, columns, Qm, offset
  localparam [2:0] CREDITS = FIFO_DEPTH;

  // READ SEQUENCE
  // Row i of group g is the run of e-indices from i E/Qm + 64g, min(64, E/Qm - 64g) long.
  reg         active_q;
  reg  [15:0] row_len_q;
  reg  [ 3:0] qm_q;
  reg  [ 5:0] offset_q;
  reg  [ 2:0] row_q;
  reg  [15:0] row_base_q;
  reg  [15:0] group_base_q;
  reg  [ 2:0] reserved_q;  // rows read and not yet taken by the transposer
  wire        row_pop;

  wire [15:0] remain = row_len_q - group_base_q;
  wire        group_last = (remain <= 16'd64);
  wire [ 6:0] group_cols = group_last ? remain[6:0] : 7'd64;
  wire        row_last = ({1'b0, row_q} == qm_q - 4'd1);
  wire        credit_ok = (reserved_q < CREDITS) || row_pop;
  wire        issue = active_q && credit_ok;
  wire [14:0] rd_start = row_base_q[14:0] + group_base_q[14:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      row_q        <= 3'd0;
      row_base_q   <= 16'd0;
      group_base_q <= 16'd0;
      reserved_q   <= 3'd0;
    end else begin
      if (mz_sor_tps_start_i && !active_q) begin
        active_q     <= 1'b1;
        row_q        <= 3'd0;
        row_base_q   <= 16'd0;
        group_base_q <= 16'd0;
      end else if (issue) begin
        if (row_last) begin
          row_q        <= 3'd0;
          row_base_q   <= 16'd0;
          group_base_q <= group_base_q + 16'd64;
          if (group_last) begin
            active_q <= 1'b0;
          end
        end else begin
          row_q      <= row_q + 3'd1;
          row_base_q <= row_base_q + row_len_q;
        end
      end
      reserved_q <= reserved_q + {2'd0, issue} - {2'd0, row_pop};
    end
  end

  always @(posedge clk) begin
    if (mz_sor_tps_start_i && !active_q) begin
      row_len_q <= mz_sor_tps_row_len_i;
      qm_q      <= mz_sor_tps_qm_i;
      offset_q  <= mz_sor_tps_offset_i;
    end
  end

  assign mz_sor_tps_rd_en_o = issue;
  assign mz_sor_tps_rd_start_o = rd_start;
  assign mz_sor_tps_rd_done_o = issue && row_last && group_last;
  assign mz_sor_tps_rd_idle_o = !active_q;

  // ROTATION TO COLUMN ORDER
  // RAM lane (s + c) mod 64 holds column c of a run that starts at e-index s.
  reg              p0_valid_q;
  reg [       5:0] p0_shift_q;
  reg [SIDE_W-1:0] p0_side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      p0_shift_q <= rd_start[5:0];
      p0_side_q  <= {row_last, row_last && group_last, group_cols, qm_q, offset_q};
    end
  end

  wire [511:0] p0_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (0)
  ) u_rot_lo (
      .mz_rrc_rot_data_i  (mz_sor_tps_rd_data_i),
      .mz_rrc_rot_amount_i(p0_shift_q),
      .mz_rrc_rot_data_o  (p0_rot)
  );

  reg              p1_valid_q;
  reg [       5:0] p1_shift_q;
  reg [SIDE_W-1:0] p1_side_q;
  reg [     511:0] p1_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid_q;
    end
  end

  always @(posedge clk) begin
    if (p0_valid_q) begin
      p1_shift_q <= p0_shift_q;
      p1_side_q  <= p0_side_q;
      p1_data_q  <= p0_rot;
    end
  end

  wire [511:0] p1_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (0)
  ) u_rot_hi (
      .mz_rrc_rot_data_i  (p1_data_q),
      .mz_rrc_rot_amount_i(p1_shift_q),
      .mz_rrc_rot_data_o  (p1_rot)
  );

  reg              p2_valid_q;
  reg [SIDE_W-1:0] p2_side_q;
  reg [     511:0] p2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_q) begin
      p2_side_q <= p1_side_q;
      p2_data_q <= p1_rot;
    end
  end

  // ROW FIFO
  // A read cannot be held once issued, so reads issue only against free entries.
  wire                     fifo_push_ready;
  wire                     fifo_pop_valid;
  wire [SIDE_W+511:0]      fifo_pop_data;
  wire [              2:0] fifo_count;

  mz_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(SIDE_W + 512)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(p2_valid_q),
      .push_ready(fifo_push_ready),
      .push_data ({p2_side_q, p2_data_q}),
      .pop_valid (fifo_pop_valid),
      .pop_ready (row_pop),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  wire [511:0] row_data = fifo_pop_data[511:0];
  wire [  5:0] row_offset = fifo_pop_data[517:512];
  wire [  3:0] row_qm = fifo_pop_data[521:518];
  wire [  6:0] row_cols = fifo_pop_data[528:522];
  wire         row_block_last = fifo_pop_data[529];
  wire         row_group_end = fifo_pop_data[530];

  // TRANSPOSER FILL
  reg          fill_half_q;
  reg  [  2:0] fill_row_q;
  reg  [  1:0] full_q;
  reg  [  9:0] half_bytes_q   [0:1];
  reg  [  3:0] half_qm_q      [0:1];
  reg  [  5:0] half_offset_q  [0:1];
  reg  [  1:0] half_last_q;
  reg  [511:0] cell_q         [0:2*ROWS-1];

  wire [  9:0] cols_word = {3'd0, row_cols};
  wire [  9:0] group_bytes = (row_qm == 4'd1) ? cols_word :
      (row_qm == 4'd2) ? (cols_word << 1) : (row_qm == 4'd4) ? (cols_word << 2) :
      (row_qm == 4'd6) ? ((cols_word << 2) + (cols_word << 1)) : (cols_word << 3);

  // DRAIN SIDE
  reg          emit_half_q;
  reg  [  2:0] emit_beat_q;
  wire         emit_fire;
  wire [  9:0] emit_left = half_bytes_q[emit_half_q] - {1'b0, emit_beat_q, 6'd0};
  wire         emit_half_end = (emit_left <= 10'd64);

  assign row_pop = fifo_pop_valid && !full_q[fill_half_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_half_q <= 1'b0;
      fill_row_q  <= 3'd0;
      full_q      <= 2'b00;
      half_last_q <= 2'b00;
      emit_half_q <= 1'b0;
      emit_beat_q <= 3'd0;
    end else begin
      if (row_pop) begin
        if (row_group_end) begin
          fill_half_q              <= !fill_half_q;
          fill_row_q               <= 3'd0;
          half_last_q[fill_half_q] <= row_block_last;
        end else begin
          fill_row_q <= fill_row_q + 3'd1;
        end
      end
      if (emit_fire) begin
        if (emit_half_end) begin
          emit_half_q <= !emit_half_q;
          emit_beat_q <= 3'd0;
        end else begin
          emit_beat_q <= emit_beat_q + 3'd1;
        end
      end
      // Fill sets only an empty half and the drain clears only a full one, so they never meet.
      full_q <= (full_q | ({1'b0, row_pop && row_group_end} << fill_half_q)) &
          ~({1'b0, emit_fire && emit_half_end} << emit_half_q);
    end
  end

  always @(posedge clk) begin
    if (row_pop) begin
      cell_q[{fill_half_q, fill_row_q}] <= row_data;
    end
    if (row_pop && row_group_end) begin
      half_bytes_q[fill_half_q]  <= group_bytes;
      half_qm_q[fill_half_q]     <= row_qm;
      half_offset_q[fill_half_q] <= row_offset;
    end
  end

  // BEAT SELECT
  // Lane l of beat b of a group is f at group offset m = 64b + l, which row m mod Qm holds in
  // column m / Qm.
  wire [3:0] emit_qm = half_qm_q[emit_half_q];
  wire [4:0] qm_sel = {emit_qm == 4'd8, emit_qm == 4'd6, emit_qm == 4'd4, emit_qm == 4'd2,
                       emit_qm == 4'd1};
  wire [ROWS*512-1:0] emit_rows;
  wire [511:0] emit_data;

  genvar row;
  genvar lane;
  genvar option;
  genvar beat;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_rows
      localparam [2:0] ROW_INDEX = row;
      assign emit_rows[row*512+:512] = cell_q[{emit_half_q, ROW_INDEX}];
    end

    for (lane = 0; lane < COLS; lane = lane + 1) begin : g_lane
      wire [8*40-1:0] term;
      reg  [     7:0] value;
      integer         index;

      for (option = 0; option < 5; option = option + 1) begin : g_qm
        localparam integer QM = (option == 0) ? 1 : (option == 1) ? 2 : (option == 2) ? 4 :
            (option == 3) ? 6 : 8;
        for (beat = 0; beat < 8; beat = beat + 1) begin : g_beat
          if (beat < QM) begin : g_used
            localparam integer M = 64 * beat + lane;
            localparam integer SRC_ROW = M % QM;
            localparam integer SRC_COL = M / QM;
            assign term[(option*8+beat)*8+:8] =
                (qm_sel[option] && (emit_beat_q == beat)) ?
                emit_rows[SRC_ROW*512+SRC_COL*8+:8] : 8'd0;
          end else begin : g_unused
            assign term[(option*8+beat)*8+:8] = 8'd0;
          end
        end
      end

      always @* begin
        value = 8'd0;
        for (index = 0; index < 40; index = index + 1) begin
          value = value | term[index*8+:8];
        end
      end

      assign emit_data[lane*8+:8] = value;
    end
  endgenerate

  assign emit_fire = full_q[emit_half_q] && mz_sor_tps_beat_ready_i;

  assign mz_sor_tps_beat_valid_o = full_q[emit_half_q];
  assign mz_sor_tps_beat_data_o = emit_data;
  assign mz_sor_tps_beat_count_o = emit_half_end ? emit_left[6:0] : 7'd64;
  assign mz_sor_tps_beat_last_o = emit_half_end && half_last_q[emit_half_q];
  assign mz_sor_tps_beat_offset_o = half_offset_q[emit_half_q];
  assign mz_sor_tps_idle_o = !active_q && (reserved_q == 3'd0) && (full_q == 2'b00);

  wire unused = fifo_push_ready | (|fifo_count) | (|emit_left[9:7]);

endmodule
