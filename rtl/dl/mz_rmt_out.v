// Bit interleaving from the transposer, bit packing across code blocks, and the output writes.
module mz_rmt_out (
    input wire clk,
    input wire rst_n,

    // BLOCK IN THE TRANSPOSER
    input  wire        mz_rmt_out_blk_valid_i,
    output wire        mz_rmt_out_blk_take_o,        // pulse: parameters taken
    output reg         mz_rmt_out_blk_release_o,     // pulse: transposer buffer read
    input  wire        mz_rmt_out_blk_tbuf_i,
    input  wire        mz_rmt_out_blk_skip_i,
    input  wire        mz_rmt_out_blk_end_i,   // with skip: a normal end, with the tail beat
    input  wire [ 5:0] mz_rmt_out_blk_job_i,
    input  wire        mz_rmt_out_blk_first_i,
    input  wire        mz_rmt_out_blk_last_i,
    input  wire [ 3:0] mz_rmt_out_blk_qm_i,
    input  wire [15:0] mz_rmt_out_blk_e_i,
    input  wire [15:0] mz_rmt_out_blk_row_bits_i,
    input  wire [ 6:0] mz_rmt_out_blk_row_stride_i,
    input  wire [63:0] mz_rmt_out_blk_out_addr_i,
    input  wire [31:0] mz_rmt_out_blk_bit_offset_i,
    input  wire [ 7:0] mz_rmt_out_blk_num_cb_i,
    input  wire [23:0] mz_rmt_out_blk_tb_crc_i,
    input  wire        mz_rmt_out_blk_in_rd_err_i,

    // TRANSPOSER READS
    output reg          mz_rmt_out_tps_re_o,
    output reg  [ 63:0] mz_rmt_out_tps_raddr_o,  // 8 banks x 8 bits
    input  wire [511:0] mz_rmt_out_tps_rdata_i,  // 8 banks x 64 bits

    // DMA WRITE CLIENT
    output reg          mz_rmt_out_wrreq_valid_o,
    input  wire         mz_rmt_out_wrreq_ready_i,
    output reg  [ 63:0] mz_rmt_out_wrreq_addr_o,
    output reg  [ 15:0] mz_rmt_out_wrreq_beats_o,
    output reg  [  3:0] mz_rmt_out_wrreq_id_o,
    output reg  [ 15:0] mz_rmt_out_wrreq_tag_o,
    input  wire         mz_rmt_out_wrreq_issued_i,  // pulse: a request's last burst went to AW
    output wire         mz_rmt_out_wr_valid_o,
    input  wire         mz_rmt_out_wr_ready_i,
    output wire [511:0] mz_rmt_out_wr_data_o,
    output wire [ 63:0] mz_rmt_out_wr_strb_o,

    // COMPLETION
    output wire         mz_rmt_out_done_valid_o,
    input  wire         mz_rmt_out_done_ready_i,
    output reg  [  5:0] mz_rmt_out_done_job_o,
    output reg  [511:0] mz_rmt_out_done_rec_o,
    output wire         mz_rmt_out_idle_o
);

  `include "mz_defs.vh"

  localparam BEAT_W = MZ_AXI_DATA_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_W = MZ_AXI_DATA_W + MZ_AXI_STRB_W;
  localparam [3:0] CREDIT = 4'd6;  // beats the FIFO can take from the pipeline, one kept for the tail
  localparam TPS_HALF = 72;
  localparam UNISSUED_W = 6;
  localparam [1:0] KIND_DATA = 2'd0;  // write tag kind, as in the output packer

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_STREAM = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;

  reg [ 2:0] state_q;

  // BLOCK
  reg        tbuf_q;
  reg        skip_q;
  reg        end_q;
  reg [ 5:0] job_q;
  reg        first_q;
  reg        last_q;
  reg [ 3:0] qm_q;
  reg [15:0] e_q;
  reg [15:0] row_bits_q;
  reg [ 6:0] row_stride_q;
  reg [63:0] out_addr_q;
  reg [31:0] bit_offset_q;
  reg [ 7:0] num_cb_q;
  reg [23:0] tb_crc_q;
  reg        in_rd_err_q;
  reg [ 9:0] words_q;  // transposer words per row
  reg [ 9:0] word_q;
  reg [ 7:0] passed_q;

  assign mz_rmt_out_blk_take_o = (state_q == ST_IDLE) && mz_rmt_out_blk_valid_i;

  // OUTPUT RANGE
  wire [      31:0] end_bit = bit_offset_q + {16'd0, e_q};
  wire [      22:0] first_beat = bit_offset_q[31:9];
  wire              end_partial = (end_bit[8:0] != 9'd0);
  wire [      15:0] full_beats = end_bit[24:9] - first_beat[15:0];
  wire [      15:0] req_beats = full_beats + {15'd0, last_q && end_partial};

  // CARRY SLOTS
  // The running job and one job that a queue-0 job preempted each keep their partial beat.
  reg  [       1:0] slot_valid_q;
  reg  [       5:0] slot_job_q [0:1];
  reg  [BEAT_W-1:0] slot_data_q [0:1];
  reg  [       7:0] slot_passed_q [0:1];

  wire [       1:0] slot_hit;
  assign slot_hit[0] = slot_valid_q[0] && (slot_job_q[0] == job_q);
  assign slot_hit[1] = slot_valid_q[1] && (slot_job_q[1] == job_q);
  wire                 hit_slot = slot_hit[1];
  wire                 free_slot = slot_valid_q[0];  // slot 1 when slot 0 holds a job

  // PACKER
  reg     [BEAT_W-1:0] pack_q;
  reg     [       8:0] pack_count_q;

  // TRANSPOSER READ
  wire    [       3:0] fifo_count;
  reg                  s0_valid_q;
  reg     [       6:0] s0_bits_q;
  reg     [       6:0] s0_bits_next_q;  // second word of a one-row block
  reg     [       2:0] s0_rotate_q;
  reg                  s1_valid_q;
  reg     [       6:0] s1_bits_q;
  reg     [       6:0] s1_bits_next_q;
  reg     [       2:0] s1_rotate_q;
  reg                  s2_valid_q;
  reg     [BEAT_W-1:0] s2_chunk_q;
  reg     [       9:0] s2_count_q;

  wire    [       3:0] in_flight = {3'd0, s0_valid_q} + {3'd0, s1_valid_q} + {3'd0, s2_valid_q};
  wire                 credit = (fifo_count + in_flight) < CREDIT;
  wire                 issue = (state_q == ST_STREAM) && credit;
  // With Qm = 1 two words of the single row are read at once, from neighbouring banks.
  wire                 one_row = (qm_q == 4'd1);
  wire    [       9:0] word_step = one_row ? 10'd2 : 10'd1;
  wire    [       9:0] word_next = word_q + 10'd1;
  wire                 issue_last = (word_q + word_step >= words_q);
  wire                 has_next = one_row && (word_next < words_q);
  wire    [       6:0] last_bits = (row_bits_q[5:0] == 6'd0) ? 7'd64 : {1'b0, row_bits_q[5:0]};
  wire    [       7:0] tps_base = tbuf_q ? TPS_HALF[7:0] : 8'd0;

  // Row i of word w sits in bank (i + w) mod 8 at row i's base plus w / 8.
  reg     [      63:0] bank_addr;
  reg     [       2:0] bank_row;
  integer              bank_index;

  always @(*) begin
    for (bank_index = 0; bank_index < 8; bank_index = bank_index + 1) begin
      bank_row = bank_index[2:0] - word_q[2:0];
      bank_addr[bank_index*8+:8] = tps_base;
      if (one_row) begin
        bank_addr[bank_index*8+:8] = tps_base + {1'b0, (bank_row[0] ? word_next[9:3] : word_q[9:3])};
      end else if ({1'b0, bank_row} < qm_q) begin
        bank_addr[bank_index*8+:8] = tps_base + {1'b0, word_q[9:3]} +
            ({5'd0, bank_row} * {1'b0, row_stride_q});
      end
    end
  end

  // INTERLEAVE
  // Chunk bit b Qm + i is bit b of row i, which is f_(i + j Qm) = e_(i E / Qm + j).
  wire [BEAT_W-1:0] rows;
  wire [BEAT_W-1:0] chunk_qm1;
  wire [BEAT_W-1:0] chunk_qm2;
  wire [BEAT_W-1:0] chunk_qm4;
  wire [BEAT_W-1:0] chunk_qm6;
  wire [BEAT_W-1:0] chunk_qm8;
  genvar row, bit_index;

  generate
    for (row = 0; row < 8; row = row + 1) begin : g_rotate
      wire [2:0] bank = row[2:0] + s1_rotate_q;
      assign rows[row*64+:64] = mz_rmt_out_tps_rdata_i[bank*64+:64];
    end

    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin : g_bit
      for (row = 0; row < 8; row = row + 1) begin : g_row
        assign chunk_qm8[bit_index*8+row] = rows[row*64+bit_index];
        if (row < 6) begin : g_qm6
          assign chunk_qm6[bit_index*6+row] = rows[row*64+bit_index];
        end
        if (row < 4) begin : g_qm4
          assign chunk_qm4[bit_index*4+row] = rows[row*64+bit_index];
        end
        if (row < 2) begin : g_qm2
          assign chunk_qm2[bit_index*2+row] = rows[row*64+bit_index];
        end
      end
    end
  endgenerate

  assign chunk_qm1 = {384'd0, (s1_bits_next_q != 7'd0) ? rows[127:64] : 64'd0, rows[63:0]};
  assign chunk_qm2[BEAT_W-1:128] = {(BEAT_W - 128) {1'b0}};
  assign chunk_qm4[BEAT_W-1:256] = {(BEAT_W - 256) {1'b0}};
  assign chunk_qm6[BEAT_W-1:384] = {(BEAT_W - 384) {1'b0}};

  reg [BEAT_W-1:0] chunk;
  reg [       9:0] chunk_count;

  always @(*) begin
    case (qm_q)
      4'd2: begin
        chunk       = chunk_qm2;
        chunk_count = {2'd0, s1_bits_q, 1'b0};
      end
      4'd4: begin
        chunk       = chunk_qm4;
        chunk_count = {1'd0, s1_bits_q, 2'b0};
      end
      4'd6: begin
        chunk       = chunk_qm6;
        chunk_count = {1'd0, s1_bits_q, 2'b0} + {2'd0, s1_bits_q, 1'b0};
      end
      4'd8: begin
        chunk       = chunk_qm8;
        chunk_count = {s1_bits_q, 3'b0};
      end
      default: begin
        chunk       = chunk_qm1;
        chunk_count = {3'd0, s1_bits_q} + {3'd0, s1_bits_next_q};
      end
    endcase
  end

  // PACK
  wire [2*BEAT_W-1:0] packed_bits = {{BEAT_W{1'b0}}, pack_q} |
      ({{BEAT_W{1'b0}}, s2_chunk_q} << pack_count_q);
  wire [9:0] packed_count = {1'b0, pack_count_q} + s2_count_q;
  wire beat_full = s2_valid_q && packed_count[9];

  // TAIL BEAT
  wire [6:0] tail_bytes = {1'b0, pack_count_q[8:3]} + {6'd0, (pack_count_q[2:0] != 3'd0)};
  wire [MZ_AXI_STRB_W-1:0] tail_strb = tail_bytes[6] ? {MZ_AXI_STRB_W{1'b1}} :
      ((64'd1 << tail_bytes[5:0]) - 64'd1);
  wire tail_needed = last_q && (!skip_q || end_q) && (pack_count_q != 9'd0);

  // DONE
  // The DMA grants a burst only once all its beats are staged, so a record of the output packer,
  // one beat long, could pass the job's last output burst. Done waits until every request taken
  // before the job ended has its last burst in AW.
  reg done_pend_q;
  reg [UNISSUED_W-1:0] unissued_q;  // requests taken by the DMA with bursts not all on AW
  reg [UNISSUED_W-1:0] wait_q;  // of those, the ones ahead of the pending record
  wire req_fire = mz_rmt_out_wrreq_valid_o && mz_rmt_out_wrreq_ready_i;
  wire [UNISSUED_W-1:0] unissued_next = unissued_q + {{(UNISSUED_W - 1) {1'b0}}, req_fire} -
      {{(UNISSUED_W - 1) {1'b0}}, mz_rmt_out_wrreq_issued_i};
  wire job_end = last_q || skip_q;
  wire fifo_room = (fifo_count < FIFO_DEPTH[3:0]);
  wire                finish_ok = !mz_rmt_out_wrreq_valid_o && !(job_end && done_pend_q) &&
      (!tail_needed || fifo_room);
  wire finish = (state_q == ST_FINISH) && finish_ok;
  wire aborted = skip_q && !end_q;
  wire [7:0] status = aborted ? MZ_ST_ABORTED : in_rd_err_q ? MZ_ST_IN_RD_ERR : MZ_ST_OK;
  wire [7:0] passed_after = passed_q + {7'd0, !skip_q};  // blocks written, this one included

  // OUTPUT FIFO
  wire push_valid = beat_full || (finish && tail_needed);
  wire [      FIFO_W-1:0] push_data = beat_full ? {{MZ_AXI_STRB_W{1'b1}}, packed_bits[BEAT_W-1:0]} :
      {tail_strb, pack_q};
  wire unused_push_ready;
  wire [FIFO_W-1:0] pop_data;

  mz_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(unused_push_ready),
      .push_data (push_data),
      .pop_valid (mz_rmt_out_wr_valid_o),
      .pop_ready (mz_rmt_out_wr_ready_i),
      .pop_data  (pop_data),
      .count     (fifo_count)
  );

  assign mz_rmt_out_wr_data_o = pop_data[BEAT_W-1:0];
  assign mz_rmt_out_wr_strb_o = pop_data[FIFO_W-1:BEAT_W];

  // CONTROL
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                  <= ST_IDLE;
      tbuf_q                   <= 1'b0;
      skip_q                   <= 1'b0;
      end_q                    <= 1'b0;
      job_q                    <= 6'd0;
      first_q                  <= 1'b0;
      last_q                   <= 1'b0;
      qm_q                     <= 4'd0;
      e_q                      <= 16'd0;
      row_bits_q               <= 16'd0;
      row_stride_q             <= 7'd0;
      out_addr_q               <= 64'd0;
      bit_offset_q             <= 32'd0;
      num_cb_q                 <= 8'd0;
      tb_crc_q                 <= 24'd0;
      in_rd_err_q              <= 1'b0;
      words_q                  <= 10'd0;
      word_q                   <= 10'd0;
      passed_q                 <= 8'd0;
      slot_valid_q             <= 2'd0;
      pack_q                   <= {BEAT_W{1'b0}};
      pack_count_q             <= 9'd0;
      s0_valid_q               <= 1'b0;
      s0_bits_q                <= 7'd0;
      s0_bits_next_q           <= 7'd0;
      s1_bits_next_q           <= 7'd0;
      s0_rotate_q              <= 3'd0;
      s1_valid_q               <= 1'b0;
      s1_bits_q                <= 7'd0;
      s1_rotate_q              <= 3'd0;
      s2_valid_q               <= 1'b0;
      s2_chunk_q               <= {BEAT_W{1'b0}};
      s2_count_q               <= 10'd0;
      done_pend_q              <= 1'b0;
      unissued_q               <= {UNISSUED_W{1'b0}};
      wait_q                   <= {UNISSUED_W{1'b0}};
      mz_rmt_out_blk_release_o <= 1'b0;
      mz_rmt_out_tps_re_o      <= 1'b0;
      mz_rmt_out_tps_raddr_o   <= 64'd0;
      mz_rmt_out_wrreq_valid_o <= 1'b0;
      mz_rmt_out_wrreq_addr_o  <= 64'd0;
      mz_rmt_out_wrreq_beats_o <= 16'd0;
      mz_rmt_out_wrreq_id_o    <= 4'd0;
      mz_rmt_out_wrreq_tag_o   <= 16'd0;
      mz_rmt_out_done_job_o    <= 6'd0;
      mz_rmt_out_done_rec_o    <= 512'd0;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        slot_job_q[slot]    <= 6'd0;
        slot_data_q[slot]   <= {BEAT_W{1'b0}};
        slot_passed_q[slot] <= 8'd0;
      end
    end else begin
      mz_rmt_out_blk_release_o <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (mz_rmt_out_blk_valid_i) begin
            tbuf_q       <= mz_rmt_out_blk_tbuf_i;
            skip_q       <= mz_rmt_out_blk_skip_i;
            end_q        <= mz_rmt_out_blk_end_i;
            job_q        <= mz_rmt_out_blk_job_i;
            first_q      <= mz_rmt_out_blk_first_i;
            last_q       <= mz_rmt_out_blk_last_i;
            qm_q         <= mz_rmt_out_blk_qm_i;
            e_q          <= mz_rmt_out_blk_e_i;
            row_bits_q   <= mz_rmt_out_blk_row_bits_i;
            row_stride_q <= mz_rmt_out_blk_row_stride_i;
            out_addr_q   <= mz_rmt_out_blk_out_addr_i;
            bit_offset_q <= mz_rmt_out_blk_bit_offset_i;
            num_cb_q     <= mz_rmt_out_blk_num_cb_i;
            tb_crc_q     <= mz_rmt_out_blk_tb_crc_i;
            in_rd_err_q  <= mz_rmt_out_blk_in_rd_err_i;
            state_q      <= ST_SETUP;
          end
        end

        // CARRY AND REQUEST
        ST_SETUP: begin
          if (!mz_rmt_out_wrreq_valid_o) begin
            words_q      <= row_bits_q[15:6] + {9'd0, (row_bits_q[5:0] != 6'd0)};
            word_q       <= 10'd0;
            pack_count_q <= bit_offset_q[8:0];
            pack_q       <= {BEAT_W{1'b0}};
            passed_q     <= 8'd0;
            if (!first_q && (|slot_hit)) begin
              pack_q                 <= slot_data_q[hit_slot];
              passed_q               <= slot_passed_q[hit_slot];
              slot_valid_q[hit_slot] <= 1'b0;
            end
            if (!aborted && (req_beats != 16'd0)) begin
              mz_rmt_out_wrreq_valid_o <= 1'b1;
              mz_rmt_out_wrreq_addr_o  <= out_addr_q + {35'd0, first_beat, 6'd0};
              mz_rmt_out_wrreq_beats_o <= req_beats;
              mz_rmt_out_wrreq_id_o    <= {1'b0, job_q[5:3]};
              mz_rmt_out_wrreq_tag_o   <= {KIND_DATA, 8'd0, job_q};
            end
            state_q <= skip_q ? ST_FINISH : ST_STREAM;
          end
        end

        ST_STREAM: begin
          if (issue) begin
            word_q <= word_q + word_step;
            if (issue_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          if (!s0_valid_q && !s1_valid_q && !s2_valid_q) begin
            state_q <= ST_FINISH;
          end
        end

        default: begin
          if (finish) begin
            if (job_end) begin
              done_pend_q                           <= 1'b1;
              wait_q                                <= unissued_next;
              mz_rmt_out_done_job_o                 <= job_q;
              mz_rmt_out_done_rec_o                 <= 512'd0;
              mz_rmt_out_done_rec_o[MZ_C_STATUS+:8] <= status;
              if (!aborted) begin
                mz_rmt_out_done_rec_o[MZ_C_NUM_CB+:8]    <= num_cb_q;
                mz_rmt_out_done_rec_o[MZ_C_CB_PASSED+:8] <= passed_after;
                mz_rmt_out_done_rec_o[MZ_C_IN_RD_ERR]    <= in_rd_err_q;
                mz_rmt_out_done_rec_o[MZ_C_TB_CRC+:24]   <= tb_crc_q;
              end
            end else begin
              slot_valid_q[free_slot]  <= 1'b1;
              slot_job_q[free_slot]    <= job_q;
              slot_data_q[free_slot]   <= pack_q;
              slot_passed_q[free_slot] <= passed_after;
            end
            mz_rmt_out_blk_release_o <= 1'b1;
            state_q                  <= ST_IDLE;
          end
        end
      endcase

      // REQUEST HANDSHAKE
      if (req_fire) begin
        mz_rmt_out_wrreq_valid_o <= 1'b0;
      end
      unissued_q <= unissued_next;

      // COMPLETION
      if (done_pend_q && (wait_q != {UNISSUED_W{1'b0}}) && mz_rmt_out_wrreq_issued_i) begin
        wait_q <= wait_q - {{(UNISSUED_W - 1) {1'b0}}, 1'b1};
      end
      if (mz_rmt_out_done_valid_o && mz_rmt_out_done_ready_i) begin
        done_pend_q <= 1'b0;
      end

      // READ STAGE
      mz_rmt_out_tps_re_o <= issue;
      s0_valid_q          <= issue;
      if (issue) begin
        mz_rmt_out_tps_raddr_o <= bank_addr;
        s0_bits_q <= (word_next == words_q) ? last_bits : 7'd64;
        s0_bits_next_q <= !has_next ? 7'd0 : (word_next + 10'd1 == words_q) ? last_bits : 7'd64;
        s0_rotate_q <= word_q[2:0];
      end
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_bits_q <= s0_bits_q;
        s1_bits_next_q <= s0_bits_next_q;
        s1_rotate_q <= s0_rotate_q;
      end

      // INTERLEAVE STAGE
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_chunk_q <= chunk;
        s2_count_q <= chunk_count;
      end

      // PACK STAGE
      if (s2_valid_q) begin
        if (beat_full) begin
          pack_q       <= packed_bits[2*BEAT_W-1:BEAT_W];
          pack_count_q <= packed_count[8:0];
        end else begin
          pack_q       <= packed_bits[BEAT_W-1:0];
          pack_count_q <= packed_count[8:0];
        end
      end
    end
  end

  assign mz_rmt_out_done_valid_o = done_pend_q && (wait_q == {UNISSUED_W{1'b0}});
  assign mz_rmt_out_idle_o = (state_q == ST_IDLE) && !done_pend_q && !mz_rmt_out_wrreq_valid_o &&
      !mz_rmt_out_wr_valid_o && (unissued_q == {UNISSUED_W{1'b0}});

  wire unused = unused_push_ready || (|end_bit[31:25]);

endmodule
