// Hard-bit realignment of one code block into 64-byte beats at a byte offset, with its TB CRC.
module mz_opk_pack (
    input  wire         clk,
    input  wire         rst_n,

    // BLOCK SETUP
    input  wire         mz_opk_pack_start_i,   // pulse, with the fields below
    input  wire [  5:0] mz_opk_pack_offset_i,  // first byte within its beat
    input  wire [ 12:0] mz_opk_pack_bytes_i,   // payload bytes written
    input  wire [ 15:0] mz_opk_pack_seg_i,     // bits covered by the TB CRC
    input  wire [  1:0] mz_opk_pack_sel_i,

    // HARD BITS
    input  wire         mz_opk_pack_in_valid_i,
    output wire         mz_opk_pack_in_ready_o,
    input  wire [127:0] mz_opk_pack_in_data_i,
    input  wire [  7:0] mz_opk_pack_in_nbits_i,
    input  wire         mz_opk_pack_in_last_i,

    // BEATS
    output wire         mz_opk_pack_out_valid_o,
    input  wire         mz_opk_pack_out_ready_i,
    output wire [511:0] mz_opk_pack_out_data_o,
    output wire [ 63:0] mz_opk_pack_out_strb_o,
    output wire         mz_opk_pack_out_last_o,

    // STATUS
    output wire         mz_opk_pack_done_o,    // every bit taken and the CRC final
    output wire [ 23:0] mz_opk_pack_crc_o,
    output wire         mz_opk_pack_idle_o
);

  localparam CHUNK = 128;
  localparam BEAT = 512;
  localparam STRB = 64;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = BEAT + STRB + 1;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam CHUNK_COUNT_W = 10;

  // BLOCK FIELDS
  reg                      busy_q;
  reg  [              3:0] shift_q;        // bytes within a 128-bit lane
  reg  [              1:0] lane0_q;
  reg  [CHUNK_COUNT_W-1:0] out_chunks_q;   // output chunks holding payload bytes
  reg  [CHUNK_COUNT_W-1:0] taken_q;        // input chunks taken
  reg  [             15:0] seg_left_q;
  reg  [              1:0] sel_q;
  reg  [           STRB-1:0] first_strb_q;
  reg  [           STRB-1:0] last_strb_q;
  reg                      first_beat_q;
  reg                      input_done_q;
  reg                      flush_q;        // one output chunk is left after the last input
  reg  [        CHUNK-1:0] previous_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [             13:0] span = {10'd0, mz_opk_pack_offset_i[3:0]} + {1'b0, mz_opk_pack_bytes_i} +
      14'd15;  // bytes from the first lane start, rounded up to whole lanes
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              5:0] end_byte = mz_opk_pack_offset_i + mz_opk_pack_bytes_i[5:0];

  // INPUT
  // Every input chunk yields at most one beat, so three free entries cover the two stages.
  wire [      COUNT_W-1:0] fifo_count;
  wire                     space = (fifo_count <= 1);
  wire                     in_fire;

  assign mz_opk_pack_in_ready_o = busy_q && !input_done_q && space;
  assign in_fire = mz_opk_pack_in_valid_i && mz_opk_pack_in_ready_o;

  wire                     flush_fire = flush_q && space;
  wire [              7:0] crc_bits = (seg_left_q < {8'd0, mz_opk_pack_in_nbits_i}) ?
      seg_left_q[7:0] : mz_opk_pack_in_nbits_i;
  wire                     crc_feed = in_fire && (seg_left_q != 16'd0);

  // FUNNEL
  wire [        CHUNK-1:0] current = in_fire ? mz_opk_pack_in_data_i : {CHUNK{1'b0}};
  wire [    3*CHUNK-1:0] joined = {{CHUNK{1'b0}}, current, previous_q};  // padded for the index range
  wire [              7:0] funnel_shift = 8'd128 - {1'b0, shift_q, 3'd0};
  wire [        CHUNK-1:0] funneled = joined[{1'b0, funnel_shift}+:CHUNK];
  wire                     emit = (in_fire || flush_fire) && (taken_q < out_chunks_q);

  // STAGE 1
  reg                      s1_valid_q;
  reg  [        CHUNK-1:0] s1_chunk_q;
  reg  [              1:0] s1_lane_q;
  reg                      s1_final_q;
  reg                      s1_crc_valid_q;
  reg                      s1_crc_clear_q;
  reg                      crc_first_q;     // the next feed starts the remainder from zero
  reg  [        CHUNK-1:0] s1_crc_data_q;
  reg  [              7:0] s1_crc_bits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      shift_q        <= 4'd0;
      lane0_q        <= 2'd0;
      out_chunks_q   <= {CHUNK_COUNT_W{1'b0}};
      taken_q        <= {CHUNK_COUNT_W{1'b0}};
      seg_left_q     <= 16'd0;
      sel_q          <= 2'd0;
      first_strb_q   <= {STRB{1'b0}};
      last_strb_q    <= {STRB{1'b0}};
      input_done_q   <= 1'b0;
      flush_q        <= 1'b0;
      previous_q     <= {CHUNK{1'b0}};
      s1_valid_q     <= 1'b0;
      s1_chunk_q     <= {CHUNK{1'b0}};
      s1_lane_q      <= 2'd0;
      s1_final_q     <= 1'b0;
      s1_crc_valid_q <= 1'b0;
      s1_crc_clear_q <= 1'b0;
      crc_first_q    <= 1'b0;
      s1_crc_data_q  <= {CHUNK{1'b0}};
      s1_crc_bits_q  <= 8'd0;
    end else begin
      s1_valid_q     <= emit;
      s1_crc_valid_q <= crc_feed;
      if (mz_opk_pack_start_i) begin
        busy_q         <= 1'b1;
        shift_q        <= mz_opk_pack_offset_i[3:0];
        lane0_q        <= mz_opk_pack_offset_i[5:4];
        out_chunks_q   <= (mz_opk_pack_bytes_i == 13'd0) ? {CHUNK_COUNT_W{1'b0}} :
            span[CHUNK_COUNT_W+3:4];
        taken_q        <= {CHUNK_COUNT_W{1'b0}};
        seg_left_q     <= mz_opk_pack_seg_i;
        sel_q          <= mz_opk_pack_sel_i;
        first_strb_q   <= {STRB{1'b1}} << mz_opk_pack_offset_i;
        last_strb_q    <= (end_byte == 6'd0) ? {STRB{1'b1}} : ~({STRB{1'b1}} << end_byte);
        input_done_q   <= 1'b0;
        flush_q        <= 1'b0;
        previous_q     <= {CHUNK{1'b0}};
        crc_first_q    <= 1'b1;
      end else begin
        if (in_fire) begin
          previous_q <= mz_opk_pack_in_data_i;
          taken_q    <= taken_q + 1'b1;
          if (mz_opk_pack_in_last_i) begin
            input_done_q <= 1'b1;
            flush_q      <= (taken_q + 1'b1 < out_chunks_q);
          end
        end
        if (flush_fire) begin
          flush_q <= 1'b0;
          taken_q <= taken_q + 1'b1;
        end
        if (crc_feed) begin
          seg_left_q     <= seg_left_q - {8'd0, crc_bits};
          crc_first_q    <= 1'b0;
        end
        if (busy_q && input_done_q && !flush_q && !s1_valid_q && !s1_crc_valid_q) begin
          busy_q <= 1'b0;
        end
      end
      if (emit) begin
        s1_chunk_q <= funneled;
        s1_lane_q  <= lane0_q + taken_q[1:0];
        s1_final_q <= (taken_q + 1'b1 == out_chunks_q);
      end
      if (crc_feed) begin
        s1_crc_data_q  <= mz_opk_pack_in_data_i;
        s1_crc_clear_q <= crc_first_q;
        s1_crc_bits_q <= crc_bits;
      end
    end
  end

  // TB CRC
  mz_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (s1_crc_valid_q && s1_crc_clear_q),
      .valid   (s1_crc_valid_q),
      .poly_sel(sel_q),
      .data    (s1_crc_data_q),
      .nbits   (s1_crc_bits_q),
      .crc     (mz_opk_pack_crc_o)
  );

  // STAGE 2: LANES INTO BEATS
  reg  [BEAT-1:0] beat_q;
  reg  [BEAT-1:0] beat_next;
  wire            beat_push = s1_valid_q && ((s1_lane_q == 2'd3) || s1_final_q);
  wire [STRB-1:0] beat_strb = (first_beat_q ? first_strb_q : {STRB{1'b1}}) &
      (s1_final_q ? last_strb_q : {STRB{1'b1}});

  always @(*) begin
    beat_next = beat_q;
    case (s1_lane_q)
      2'd0: beat_next[0+:CHUNK] = s1_chunk_q;
      2'd1: beat_next[CHUNK+:CHUNK] = s1_chunk_q;
      2'd2: beat_next[2*CHUNK+:CHUNK] = s1_chunk_q;
      default: beat_next[3*CHUNK+:CHUNK] = s1_chunk_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= {BEAT{1'b0}};
      first_beat_q <= 1'b0;
    end else if (mz_opk_pack_start_i) begin
      beat_q       <= {BEAT{1'b0}};
      first_beat_q <= 1'b1;
    end else if (s1_valid_q) begin
      if (beat_push) begin
        beat_q       <= {BEAT{1'b0}};
        first_beat_q <= 1'b0;
      end else begin
        beat_q <= beat_next;
      end
    end
  end

  // BEAT QUEUE
  wire fifo_push_ready_unused;

  mz_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_push),
      .push_ready(fifo_push_ready_unused),
      .push_data ({s1_final_q, beat_strb, beat_next}),
      .pop_valid (mz_opk_pack_out_valid_o),
      .pop_ready (mz_opk_pack_out_ready_i),
      .pop_data  ({mz_opk_pack_out_last_o, mz_opk_pack_out_strb_o, mz_opk_pack_out_data_o}),
      .count     (fifo_count)
  );

  assign mz_opk_pack_done_o = !busy_q && !mz_opk_pack_start_i;
  assign mz_opk_pack_idle_o = !busy_q && (fifo_count == {COUNT_W{1'b0}});

endmodule
