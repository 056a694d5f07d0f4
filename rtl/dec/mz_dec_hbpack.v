// Gathers readout words into codeword columns and packs their bits into 128-bit beats.
module mz_dec_hbpack #(
    parameter integer LANES = 384,
    parameter integer MAXP  = 384 / LANES  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // readout setup
    input wire        mz_dec_hbpack_start_i,
    input wire [ 8:0] mz_dec_hbpack_zc_i,
    input wire [ 1:0] mz_dec_hbpack_log2p_i,
    input wire [15:0] mz_dec_hbpack_kp_i,

    // words from the shifter, in column order and word order
    input  wire             mz_dec_hbpack_issue_i,       // first word of a column issued
    output wire             mz_dec_hbpack_credit_o,
    input  wire             mz_dec_hbpack_word_valid_i,
    input  wire [      1:0] mz_dec_hbpack_word_i,
    input  wire [LANES-1:0] mz_dec_hbpack_word_bits_i,

    // beats
    output wire         mz_dec_hbpack_hb_valid_o,
    input  wire         mz_dec_hbpack_hb_ready_i,
    output wire [127:0] mz_dec_hbpack_hb_data_o,
    output wire [  7:0] mz_dec_hbpack_hb_nbits_o,
    output wire         mz_dec_hbpack_hb_last_o
);

  localparam integer BEAT = 128;
  localparam integer COL_W = LANES * MAXP;  // 384, the largest Zc
  localparam integer ACC_W = BEAT + COL_W;
  localparam integer FILL_W = $clog2(ACC_W + 1);
  localparam integer COLQ = 4;
  localparam integer CQ_PTR_W = 2;
  localparam integer CQ_COUNT_W = 3;
  localparam [FILL_W-1:0] BEAT_FILL = BEAT[FILL_W-1:0];
  localparam [FILL_W-1:0] TWO_BEATS_FILL = BEAT_FILL + BEAT_FILL;

  genvar bit_index;
  genvar word_index;

  // GATHER
  wire [      1:0] last_word = (mz_dec_hbpack_log2p_i == 2'd0) ? 2'd0 : (mz_dec_hbpack_log2p_i == 2'd1) ? 2'd1 : 2'd3;
  reg  [LANES-1:0] gather_q                                                               [0:MAXP-1];
  reg              column_ready_q;

  generate
    for (word_index = 0; word_index < MAXP; word_index = word_index + 1) begin : g_gather
      always @(posedge clk) begin
        if (mz_dec_hbpack_word_valid_i && mz_dec_hbpack_word_i == word_index) begin
          gather_q[word_index] <= mz_dec_hbpack_word_bits_i;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_ready_q <= 1'b0;
    end else begin
      column_ready_q <= mz_dec_hbpack_word_valid_i && (mz_dec_hbpack_word_i == last_word);
    end
  end

  // Bit b of a column is lane b / P of word b mod P.
  wire [COL_W-1:0] column;

  generate
    for (bit_index = 0; bit_index < COL_W; bit_index = bit_index + 1) begin : g_column
      wire one_pass;
      wire two_pass;
      wire four_pass;

      if (bit_index < LANES) begin : g_p1
        assign one_pass = gather_q[0][bit_index];
      end else begin : g_p1_none
        assign one_pass = 1'b0;
      end
      if (MAXP >= 2 && bit_index / 2 < LANES) begin : g_p2
        assign two_pass = gather_q[bit_index%2][bit_index/2];
      end else begin : g_p2_none
        assign two_pass = 1'b0;
      end
      if (MAXP >= 4) begin : g_p4
        assign four_pass = gather_q[bit_index%4][bit_index/4];
      end else begin : g_p4_none
        assign four_pass = 1'b0;
      end
      assign column[bit_index] = (mz_dec_hbpack_log2p_i == 2'd0) ? one_pass : (mz_dec_hbpack_log2p_i == 2'd1) ? two_pass : four_pass;
    end
  endgenerate

  // COLUMN QUEUE
  reg  [          15:0] push_remain_q;
  reg  [     COL_W-1:0] colq_data_q                                                            [0:COLQ-1];
  reg  [           8:0] colq_bits_q                                                            [0:COLQ-1];
  reg  [  CQ_PTR_W-1:0] colq_rd_q;
  reg  [  CQ_PTR_W-1:0] colq_wr_q;
  reg  [CQ_COUNT_W-1:0] colq_count_q;
  reg  [CQ_COUNT_W-1:0] credit_q;

  wire [           8:0] push_bits = (push_remain_q > {7'd0, mz_dec_hbpack_zc_i}) ? mz_dec_hbpack_zc_i : push_remain_q[8:0];
  wire [     COL_W-1:0] push_mask = ~({COL_W{1'b1}} << push_bits);

  always @(posedge clk) begin
    if (column_ready_q) begin
      colq_data_q[colq_wr_q] <= column & push_mask;
      colq_bits_q[colq_wr_q] <= push_bits;
    end
  end

  // PACKER
  // Beats leave through a two-entry output queue, so the packer never waits on the ready input.
  reg [ACC_W-1:0] acc_q;
  reg [FILL_W-1:0] fill_q;
  reg [15:0] emit_remain_q;
  reg [1:0] out_count_q;
  reg [BEAT-1:0] out_data_q[0:1];
  reg [7:0] out_nbits_q[0:1];
  reg out_last_q[0:1];

  wire out_pop = (out_count_q != 2'd0) && mz_dec_hbpack_hb_ready_i;
  wire out_room = (out_count_q != 2'd2);
  wire fill_full = (fill_q >= BEAT_FILL);
  wire can_emit = (fill_q != {FILL_W{1'b0}}) && (fill_full || {{(16 - FILL_W) {1'b0}}, fill_q} == emit_remain_q);
  wire emit = out_room && can_emit;
  wire [7:0] emit_bits = fill_full ? BEAT[7:0] : fill_q[7:0];
  wire emit_last = (emit_remain_q == {8'd0, emit_bits});
  wire [1:0] emit_slot = out_count_q - {1'b0, out_pop};
  wire column_avail = (colq_count_q != {CQ_COUNT_W{1'b0}});
  wire append = column_avail && (emit ? (fill_full && fill_q < TWO_BEATS_FILL) : !fill_full);
  wire [8:0] append_bits = colq_bits_q[colq_rd_q];

  // After an emit with room to append, the fill is below 128, so the column always lands at fill mod 128.
  wire [ACC_W-1:0] column_placed = {{BEAT{1'b0}}, colq_data_q[colq_rd_q]} << fill_q[6:0];
  wire [ACC_W-1:0] acc_kept = emit ? (acc_q >> BEAT) : acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_remain_q <= 16'd0;
      colq_rd_q     <= {CQ_PTR_W{1'b0}};
      colq_wr_q     <= {CQ_PTR_W{1'b0}};
      colq_count_q  <= {CQ_COUNT_W{1'b0}};
      credit_q      <= COLQ[CQ_COUNT_W-1:0];
      fill_q        <= {FILL_W{1'b0}};
      emit_remain_q <= 16'd0;
      out_count_q   <= 2'd0;
    end else if (mz_dec_hbpack_start_i) begin
      push_remain_q <= mz_dec_hbpack_kp_i;
      colq_rd_q     <= {CQ_PTR_W{1'b0}};
      colq_wr_q     <= {CQ_PTR_W{1'b0}};
      colq_count_q  <= {CQ_COUNT_W{1'b0}};
      credit_q      <= COLQ[CQ_COUNT_W-1:0];
      fill_q        <= {FILL_W{1'b0}};
      emit_remain_q <= mz_dec_hbpack_kp_i;
      out_count_q   <= 2'd0;
    end else begin
      if (column_ready_q) begin
        colq_wr_q     <= colq_wr_q + 1'b1;
        push_remain_q <= push_remain_q - {7'd0, push_bits};
      end
      if (append) begin
        colq_rd_q <= colq_rd_q + 1'b1;
      end
      colq_count_q <= colq_count_q + column_ready_q - append;
      credit_q <= credit_q + append - mz_dec_hbpack_issue_i;
      fill_q <= fill_q - (emit ? {{(FILL_W - 8) {1'b0}}, emit_bits} : {FILL_W{1'b0}}) +
          (append ? {{(FILL_W - 9) {1'b0}}, append_bits} : {FILL_W{1'b0}});
      if (emit) begin
        emit_remain_q <= emit_remain_q - {8'd0, emit_bits};
      end
      out_count_q <= out_count_q + emit - out_pop;
    end
  end

  always @(posedge clk) begin
    if (mz_dec_hbpack_start_i) begin
      acc_q <= {ACC_W{1'b0}};
    end else if (emit || append) begin
      acc_q <= acc_kept | (append ? column_placed : {ACC_W{1'b0}});
    end
  end

  // OUTPUT QUEUE
  always @(posedge clk) begin
    if (emit && emit_slot == 2'd0) begin
      out_data_q[0]  <= acc_q[BEAT-1:0];
      out_nbits_q[0] <= emit_bits;
      out_last_q[0]  <= emit_last;
    end else if (out_pop) begin
      out_data_q[0]  <= out_data_q[1];
      out_nbits_q[0] <= out_nbits_q[1];
      out_last_q[0]  <= out_last_q[1];
    end
    if (emit && emit_slot == 2'd1) begin
      out_data_q[1]  <= acc_q[BEAT-1:0];
      out_nbits_q[1] <= emit_bits;
      out_last_q[1]  <= emit_last;
    end
  end

  assign mz_dec_hbpack_credit_o   = (credit_q != {CQ_COUNT_W{1'b0}});
  assign mz_dec_hbpack_hb_valid_o = (out_count_q != 2'd0);
  assign mz_dec_hbpack_hb_data_o  = out_data_q[0];
  assign mz_dec_hbpack_hb_nbits_o = out_nbits_q[0];
  assign mz_dec_hbpack_hb_last_o  = out_last_q[0];

endmodule
