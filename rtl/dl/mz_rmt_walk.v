// Bit selection: circular-buffer walk over the code-word columns into row-aligned transposer words.
module mz_rmt_walk (
    input wire clk,
    input wire rst_n,

    // BLOCK START
    input  wire        mz_rmt_walk_start_i,       // pulse, only while idle
    input  wire        mz_rmt_walk_buf_i,
    input  wire        mz_rmt_walk_tbuf_i,
    input  wire [ 8:0] mz_rmt_walk_zc_i,
    input  wire [15:0] mz_rmt_walk_kp_i,
    input  wire [15:0] mz_rmt_walk_k_i,
    input  wire [15:0] mz_rmt_walk_ncb_i,
    input  wire [15:0] mz_rmt_walk_e_i,
    input  wire [ 3:0] mz_rmt_walk_qm_i,
    input  wire [15:0] mz_rmt_walk_row_bits_i,    // E / Qm
    input  wire [ 6:0] mz_rmt_walk_row_stride_i,  // transposer addresses per row
    input  wire [15:0] mz_rmt_walk_k0_i,
    input  wire [ 6:0] mz_rmt_walk_col0_i,        // column of k0, k0 / Zc + 2
    output wire        mz_rmt_walk_idle_o,

    // CODE-WORD READS
    output reg          mz_rmt_walk_cw_re_o,
    output reg  [  7:0] mz_rmt_walk_cw_raddr_o,
    input  wire [383:0] mz_rmt_walk_cw_rdata_i,

    // TRANSPOSER WRITES
    output reg [  7:0] mz_rmt_walk_tps_we_o,
    output reg [ 63:0] mz_rmt_walk_tps_waddr_o,  // 8 banks x 8 bits
    output reg [511:0] mz_rmt_walk_tps_wdata_o,  // 8 banks x 64 bits
    output reg         mz_rmt_walk_done_o        // pulse with the block's last transposer write
);

  localparam COL_W = 384;
  localparam ACC_W = 1024;
  localparam CNT_W = 11;
  localparam REQ_W = 17;
  localparam [CNT_W-1:0] RESERVE_MAX = 11'd640;  // a column of 384 bits still fits in ACC_W
  localparam [6:0] FIRST_COL = 7'd2;
  localparam CW_HALF = 68;  // buffer 1 starts at this address
  localparam TPS_HALF = 72;  // transposer buffer 1 starts at this address

  // BLOCK PARAMETERS
  reg              active_q;
  reg              buf_q;
  reg              tbuf_q;
  reg  [      8:0] zc_q;
  reg  [     15:0] kp_q;
  reg  [     15:0] k_q;
  reg  [     15:0] end_n_q;  // Ncb + 2 Zc
  reg  [     15:0] wrap_n_q;  // 2 Zc
  reg  [REQ_W-1:0] e_q;
  reg  [      3:0] qm_q;
  reg  [     15:0] row_bits_q;
  reg  [      6:0] row_stride_q;

  wire [     15:0] two_zc = {6'd0, mz_rmt_walk_zc_i, 1'b0};

  // COLUMN WALK
  reg  [      6:0] col_q;
  reg  [     15:0] col_n_q;  // first code-word bit of the column
  reg  [REQ_W-1:0] requested_q;  // bits of the columns read so far
  reg  [CNT_W-1:0] reserved_q;  // accumulator bits plus bits of columns in flight

  wire [     15:0] zc16 = {7'd0, zc_q};
  wire [     15:0] limit = (col_n_q < k_q) ? kp_q : end_n_q;
  wire [     15:0] span = limit - col_n_q;
  wire             has_bits = (limit > col_n_q);
  wire [      8:0] col_len = !has_bits ? 9'd0 : (span >= zc16) ? zc_q : span[8:0];
  wire [     15:0] next_n = col_n_q + zc16;
  wire [      7:0] buffer_col = {1'b0, col_q} - 8'd2;  // the buffers hold d, without columns 0 and 1
  wire             need_bits = (requested_q < e_q);
  wire             walk_step = active_q && need_bits && (reserved_q <= RESERVE_MAX);
  wire             read_col = walk_step && (col_len != 9'd0);

  // COLUMN PIPELINE
  reg              read_q;  // RAM read this cycle
  reg  [      8:0] read_len_q;
  reg              data_q;  // RAM data valid this cycle
  reg  [      8:0] data_len_q;
  reg              col_valid_q;
  reg  [COL_W-1:0] col_data_q;
  reg  [      8:0] col_len_q;

  wire [COL_W-1:0] len_mask;
  genvar bit_index;

  generate
    for (bit_index = 0; bit_index < COL_W; bit_index = bit_index + 1) begin : g_mask
      assign len_mask[bit_index] = (bit_index < data_len_q);
    end
  endgenerate

  // ACCUMULATOR
  reg  [ACC_W-1:0] acc_q;
  reg  [CNT_W-1:0] count_q;
  reg  [      2:0] row_q;
  reg  [     15:0] row_left_q;
  reg  [      9:0] word_q;
  reg  [      6:0] row_base_q;

  // Up to two words per cycle, into neighbouring banks
  wire [      7:0] take = (row_left_q < 16'd128) ? row_left_q[7:0] : 8'd128;
  wire [      6:0] take_low = take[7:6] != 2'd0 ? 7'd64 : {1'b0, take[5:0]};
  wire [      6:0] take_high = take[7] ? 7'd64 : take[6] ? {1'b0, take[5:0]} : 7'd0;
  wire             emit = active_q && ({3'd0, take} <= count_q);
  wire             row_end = ({8'd0, take} == row_left_q);
  wire             block_end = emit && row_end && ({1'b0, row_q} == qm_q - 4'd1);
  wire [CNT_W-1:0] drained = emit ? {3'd0, take} : {CNT_W{1'b0}};
  wire [CNT_W-1:0] added = col_valid_q ? {2'b0, col_len_q} : {CNT_W{1'b0}};
  wire [COL_W-1:0] col_bits = col_valid_q ? col_data_q : {COL_W{1'b0}};
  wire [ACC_W-1:0] merged = acc_q | ({{(ACC_W - COL_W) {1'b0}}, col_bits} << count_q);
  wire [     63:0] low_mask = take_low[6] ? {64{1'b1}} : ((64'd1 << take_low[5:0]) - 64'd1);
  wire [     63:0] high_mask = take_high[6] ? {64{1'b1}} : ((64'd1 << take_high[5:0]) - 64'd1);
  wire [      2:0] bank_low = row_q + word_q[2:0];
  wire [      9:0] word_high = word_q + 10'd1;
  wire [      2:0] bank_high = row_q + word_high[2:0];
  wire [      7:0] tps_base = tbuf_q ? TPS_HALF[7:0] : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q                <= 1'b0;
      buf_q                   <= 1'b0;
      tbuf_q                  <= 1'b0;
      zc_q                    <= 9'd0;
      kp_q                    <= 16'd0;
      k_q                     <= 16'd0;
      end_n_q                 <= 16'd0;
      wrap_n_q                <= 16'd0;
      e_q                     <= {REQ_W{1'b0}};
      qm_q                    <= 4'd0;
      row_bits_q              <= 16'd0;
      row_stride_q            <= 7'd0;
      col_q                   <= 7'd0;
      col_n_q                 <= 16'd0;
      requested_q             <= {REQ_W{1'b0}};
      reserved_q              <= {CNT_W{1'b0}};
      read_q                  <= 1'b0;
      read_len_q              <= 9'd0;
      data_q                  <= 1'b0;
      data_len_q              <= 9'd0;
      col_valid_q             <= 1'b0;
      col_data_q              <= {COL_W{1'b0}};
      col_len_q               <= 9'd0;
      acc_q                   <= {ACC_W{1'b0}};
      count_q                 <= {CNT_W{1'b0}};
      row_q                   <= 3'd0;
      row_left_q              <= 16'd0;
      word_q                  <= 10'd0;
      row_base_q              <= 7'd0;
      mz_rmt_walk_cw_re_o     <= 1'b0;
      mz_rmt_walk_cw_raddr_o  <= 8'd0;
      mz_rmt_walk_tps_we_o    <= 8'd0;
      mz_rmt_walk_tps_waddr_o <= 64'd0;
      mz_rmt_walk_tps_wdata_o <= 512'd0;
      mz_rmt_walk_done_o      <= 1'b0;
    end else begin
      // START
      if (mz_rmt_walk_start_i) begin
        active_q     <= 1'b1;
        buf_q        <= mz_rmt_walk_buf_i;
        tbuf_q       <= mz_rmt_walk_tbuf_i;
        zc_q         <= mz_rmt_walk_zc_i;
        kp_q         <= mz_rmt_walk_kp_i;
        k_q          <= mz_rmt_walk_k_i;
        end_n_q      <= mz_rmt_walk_ncb_i + two_zc;
        wrap_n_q     <= two_zc;
        e_q          <= {1'b0, mz_rmt_walk_e_i};
        qm_q         <= mz_rmt_walk_qm_i;
        row_bits_q   <= mz_rmt_walk_row_bits_i;
        row_stride_q <= mz_rmt_walk_row_stride_i;
        col_q        <= mz_rmt_walk_col0_i;
        col_n_q      <= mz_rmt_walk_k0_i + two_zc;
        requested_q  <= {REQ_W{1'b0}};
        reserved_q   <= {CNT_W{1'b0}};
        acc_q        <= {ACC_W{1'b0}};
        count_q      <= {CNT_W{1'b0}};
        row_q        <= 3'd0;
        row_left_q   <= mz_rmt_walk_row_bits_i;
        word_q       <= 10'd0;
        row_base_q   <= 7'd0;
      end

      // COLUMN READ
      mz_rmt_walk_cw_re_o <= read_col;
      read_q              <= read_col;
      if (read_col) begin
        mz_rmt_walk_cw_raddr_o <= buf_q ? (buffer_col + CW_HALF[7:0]) : buffer_col;
        read_len_q             <= col_len;
        requested_q            <= requested_q + {{(REQ_W - 9) {1'b0}}, col_len};
      end
      if (walk_step) begin
        if (next_n >= end_n_q) begin
          col_q   <= FIRST_COL;
          col_n_q <= wrap_n_q;
        end else begin
          col_q   <= col_q + 7'd1;
          col_n_q <= next_n;
        end
      end
      if (!mz_rmt_walk_start_i) begin
        reserved_q <= reserved_q + (read_col ? {2'b0, col_len} : {CNT_W{1'b0}}) - drained;
      end

      // MASKED COLUMN
      data_q      <= read_q;
      data_len_q  <= read_len_q;
      col_valid_q <= data_q;
      if (data_q) begin
        col_data_q <= mz_rmt_walk_cw_rdata_i & len_mask;
        col_len_q  <= data_len_q;
      end

      // ACCUMULATE AND EMIT
      if (active_q && !mz_rmt_walk_start_i) begin
        acc_q   <= merged >> drained;
        count_q <= count_q + added - drained;
      end
      mz_rmt_walk_tps_we_o <= 8'd0;
      mz_rmt_walk_done_o   <= block_end;
      if (emit) begin
        mz_rmt_walk_tps_we_o[bank_low] <= 1'b1;
        mz_rmt_walk_tps_waddr_o[bank_low*8+:8]     <= tps_base + {1'b0, row_base_q} + {1'b0, word_q[9:3]};
        mz_rmt_walk_tps_wdata_o[bank_low*64+:64] <= acc_q[63:0] & low_mask;
        if (take_high != 7'd0) begin
          mz_rmt_walk_tps_we_o[bank_high] <= 1'b1;
          mz_rmt_walk_tps_waddr_o[bank_high*8+:8]   <= tps_base + {1'b0, row_base_q} + {1'b0, word_high[9:3]};
          mz_rmt_walk_tps_wdata_o[bank_high*64+:64] <= acc_q[127:64] & high_mask;
        end
        if (row_end) begin
          row_q      <= row_q + 3'd1;
          row_left_q <= row_bits_q;
          word_q     <= 10'd0;
          row_base_q <= row_base_q + row_stride_q;
        end else begin
          row_left_q <= row_left_q - {8'd0, take};
          word_q     <= word_q + 10'd2;
        end
      end

      // END
      // Bits read past E are dropped with the accumulator. No column is in flight here, because
      // reads stop once the columns read cover E.
      if (block_end) begin
        active_q <= 1'b0;
      end
    end
  end

  assign mz_rmt_walk_idle_o = !active_q && !mz_rmt_walk_done_o;

endmodule
