// Bit selection: circular-buffer walk over the code-word columns into row-aligned transposer words.
module mz_rmt_walk (
    input wire clk,
    input wire rst_n,

    // BLOCK START
    input  wire        mz_rmt_walk_start_i,       // pulse, only while idle
    // Zc, K', K, Ncb and k0 must hold for two cycles before the start pulse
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
  reg  [      8:0] col_len_now_q;  // bits of column col_q
  reg              col_has_q;  // column col_q has bits
  reg  [      6:0] ahead_col_q;  // column after col_q
  reg  [     15:0] ahead_n_q;  // first code-word bit of column ahead_col_q
  reg  [REQ_W-1:0] requested_q;  // bits of the columns read so far
  reg  [CNT_W-1:0] reserved_q;  // accumulator bits plus bits of columns in flight
  reg  [     15:0] start_n_q;
  reg  [      9:0] start_bits_q;
  reg  [     15:0] start_ahead_n_q;
  reg              start_wrap_q;

  wire [     15:0] zc16 = {7'd0, zc_q};
  wire [     15:0] start_n = mz_rmt_walk_k0_i + two_zc;
  wire [     15:0] end_n_next = mz_rmt_walk_ncb_i + two_zc;
  wire [     15:0] start_ahead_n = start_n_q + {7'd0, mz_rmt_walk_zc_i};
  wire             start_wrap = (start_ahead_n >= end_n_next);
  wire [     15:0] next_n = ahead_n_q + zc16;
  wire             next_wrap = (next_n >= end_n_q);
  wire [      7:0] buffer_col = {1'b0, col_q} - 8'd2;  // the buffers hold d, without columns 0 and 1
  wire             need_bits = (requested_q < e_q);
  wire             walk_step = active_q && need_bits && (reserved_q <= RESERVE_MAX);
  wire             read_col = walk_step && col_has_q;

  // Has-bits flag and length of the column from n, up to Zc and cut at K' or at Ncb
  function [9:0] column_bits;
    input [15:0] n;
    input [15:0] k;
    input [15:0] kp;
    input [15:0] end_n;
    input [8:0] zc;
    reg [15:0] limit;
    reg [15:0] span;
    begin
      limit = (n < k) ? kp : end_n;
      span  = limit - n;
      if (limit <= n) begin
        column_bits = 10'd0;
      end else if (span >= {7'd0, zc}) begin
        column_bits = {1'b1, zc};
      end else begin
        column_bits = {1'b1, span[8:0]};
      end
    end
  endfunction

  wire [      9:0] start_bits = column_bits(
      start_n_q, mz_rmt_walk_k_i, mz_rmt_walk_kp_i, end_n_next, mz_rmt_walk_zc_i
  );
  wire [      9:0] ahead_bits = column_bits(ahead_n_q, k_q, kp_q, end_n_q, zc_q);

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
  reg  [      7:0] take_q;  // bits of the row taken by the next emit, up to 128
  reg  [      6:0] take_low_q;
  reg  [      6:0] take_high_q;
  reg              row_end_q;  // the next emit ends the row

  // Up to two words per cycle, into neighbouring banks
  wire             emit = active_q && ({3'd0, take_q} <= count_q);
  wire             block_end = emit && row_end_q && ({1'b0, row_q} == qm_q - 4'd1);
  wire [CNT_W-1:0] drained = emit ? {3'd0, take_q} : {CNT_W{1'b0}};
  wire [CNT_W-1:0] added = col_valid_q ? {2'b0, col_len_q} : {CNT_W{1'b0}};
  wire [COL_W-1:0] col_bits = col_valid_q ? col_data_q : {COL_W{1'b0}};
  wire [ACC_W-1:0] merged = acc_q | ({{(ACC_W - COL_W) {1'b0}}, col_bits} << count_q);
  // The masks are formed by shifting ones, not as 2^n - 1, which synthesis once built as a long borrow chain.
  wire [     63:0] low_mask = take_low_q[6] ? {64{1'b1}} : ~({64{1'b1}} << take_low_q[5:0]);
  wire [     63:0] high_mask = take_high_q[6] ? {64{1'b1}} : ~({64{1'b1}} << take_high_q[5:0]);
  wire [      2:0] bank_low = row_q + word_q[2:0];
  wire [      9:0] word_high = word_q + 10'd1;
  wire [      2:0] bank_high = row_q + word_high[2:0];
  wire [      7:0] tps_base = tbuf_q ? TPS_HALF[7:0] : 8'd0;

  // NEXT TAKE
  // A new row starts from row_bits_q. An emit that leaves bits in the row took 128 of them.
  function [7:0] take_of;
    input [15:0] left;
    take_of = (left < 16'd128) ? left[7:0] : 8'd128;
  endfunction

  function [6:0] low_of;
    input [7:0] take;
    low_of = (take[7:6] != 2'd0) ? 7'd64 : {1'b0, take[5:0]};
  endfunction

  function [6:0] high_of;
    input [7:0] take;
    high_of = take[7] ? 7'd64 : take[6] ? {1'b0, take[5:0]} : 7'd0;
  endfunction

  wire [     15:0] rest_left = row_left_q - 16'd128;
  wire [      7:0] start_take = take_of(mz_rmt_walk_row_bits_i);
  wire [      7:0] row_take = take_of(row_bits_q);
  wire [      7:0] rest_take = take_of(rest_left);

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
      start_n_q               <= 16'd0;
      start_bits_q            <= 10'd0;
      start_ahead_n_q         <= 16'd0;
      start_wrap_q            <= 1'b0;
      col_q                   <= 7'd0;
      col_len_now_q           <= 9'd0;
      col_has_q               <= 1'b0;
      ahead_col_q             <= 7'd0;
      ahead_n_q               <= 16'd0;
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
      take_q                  <= 8'd0;
      take_low_q              <= 7'd0;
      take_high_q             <= 7'd0;
      row_end_q               <= 1'b0;
      mz_rmt_walk_cw_re_o     <= 1'b0;
      mz_rmt_walk_cw_raddr_o  <= 8'd0;
      mz_rmt_walk_tps_we_o    <= 8'd0;
      mz_rmt_walk_tps_waddr_o <= 64'd0;
      mz_rmt_walk_tps_wdata_o <= 512'd0;
      mz_rmt_walk_done_o      <= 1'b0;
    end else begin
      // FIRST COLUMNS
      // Taken every cycle from the block inputs, which hold for two cycles before the start. A
      // start-time copy of the column logic would otherwise be shared with the walk step's.
      start_n_q       <= start_n;
      start_bits_q    <= start_bits;
      start_ahead_n_q <= start_ahead_n;
      start_wrap_q    <= start_wrap;

      // START
      if (mz_rmt_walk_start_i) begin
        active_q      <= 1'b1;
        buf_q         <= mz_rmt_walk_buf_i;
        tbuf_q        <= mz_rmt_walk_tbuf_i;
        zc_q          <= mz_rmt_walk_zc_i;
        kp_q          <= mz_rmt_walk_kp_i;
        k_q           <= mz_rmt_walk_k_i;
        end_n_q       <= end_n_next;
        wrap_n_q      <= two_zc;
        e_q           <= {1'b0, mz_rmt_walk_e_i};
        qm_q          <= mz_rmt_walk_qm_i;
        row_bits_q    <= mz_rmt_walk_row_bits_i;
        row_stride_q  <= mz_rmt_walk_row_stride_i;
        col_q         <= mz_rmt_walk_col0_i;
        col_len_now_q <= start_bits_q[8:0];
        col_has_q     <= start_bits_q[9];
        ahead_col_q   <= start_wrap_q ? FIRST_COL : mz_rmt_walk_col0_i + 7'd1;
        ahead_n_q     <= start_wrap_q ? two_zc : start_ahead_n_q;
        requested_q   <= {REQ_W{1'b0}};
        reserved_q    <= {CNT_W{1'b0}};
        acc_q         <= {ACC_W{1'b0}};
        count_q       <= {CNT_W{1'b0}};
        row_q         <= 3'd0;
        row_left_q    <= mz_rmt_walk_row_bits_i;
        word_q        <= 10'd0;
        row_base_q    <= 7'd0;
        row_end_q     <= (mz_rmt_walk_row_bits_i <= 16'd128);
        take_q        <= start_take;
        take_low_q    <= low_of(start_take);
        take_high_q   <= high_of(start_take);
      end

      // COLUMN READ
      mz_rmt_walk_cw_re_o <= read_col;
      read_q              <= read_col;
      if (read_col) begin
        mz_rmt_walk_cw_raddr_o <= buf_q ? (buffer_col + CW_HALF[7:0]) : buffer_col;
        read_len_q             <= col_len_now_q;
        requested_q            <= requested_q + {{(REQ_W - 9) {1'b0}}, col_len_now_q};
      end
      if (walk_step) begin
        col_q         <= ahead_col_q;
        col_len_now_q <= ahead_bits[8:0];
        col_has_q     <= ahead_bits[9];
        if (next_wrap) begin
          ahead_col_q <= FIRST_COL;
          ahead_n_q   <= wrap_n_q;
        end else begin
          ahead_col_q <= ahead_col_q + 7'd1;
          ahead_n_q   <= next_n;
        end
      end
      if (!mz_rmt_walk_start_i) begin
        reserved_q <= reserved_q + (read_col ? {2'b0, col_len_now_q} : {CNT_W{1'b0}}) - drained;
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
        if (take_high_q != 7'd0) begin
          mz_rmt_walk_tps_we_o[bank_high] <= 1'b1;
          mz_rmt_walk_tps_waddr_o[bank_high*8+:8]   <= tps_base + {1'b0, row_base_q} + {1'b0, word_high[9:3]};
          mz_rmt_walk_tps_wdata_o[bank_high*64+:64] <= acc_q[127:64] & high_mask;
        end
        if (row_end_q) begin
          row_q       <= row_q + 3'd1;
          row_left_q  <= row_bits_q;
          word_q      <= 10'd0;
          row_base_q  <= row_base_q + row_stride_q;
          row_end_q   <= (row_bits_q <= 16'd128);
          take_q      <= row_take;
          take_low_q  <= low_of(row_take);
          take_high_q <= high_of(row_take);
        end else begin
          row_left_q  <= rest_left;
          word_q      <= word_q + 10'd2;
          row_end_q   <= (rest_left <= 16'd128);
          take_q      <= rest_take;
          take_low_q  <= low_of(rest_take);
          take_high_q <= high_of(rest_take);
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
