// Encoder loader: block bytes, CRC attachment, filler and Zc-bit writes into the word store.
module mz_enc_load #(
    parameter integer LANES = 384
) (
    input wire clk,
    input wire rst_n,

    // BLOCK COMMANDS
    input  wire        mz_enc_cmd_valid_i,
    output wire        mz_enc_cmd_ready_o,
    input  wire        mz_enc_cmd_skip_i,
    input  wire [ 5:0] mz_enc_cmd_job_i,
    input  wire [ 7:0] mz_enc_cmd_cb_i,
    input  wire        mz_enc_cmd_first_i,
    input  wire        mz_enc_cmd_last_i,
    input  wire        mz_enc_cmd_slot_i,
    input  wire        mz_enc_cmd_nosched_i,
    input  wire        mz_enc_cmd_bg_i,
    input  wire [ 8:0] mz_enc_cmd_zc_i,
    input  wire [15:0] mz_enc_cmd_kp_i,
    input  wire [15:0] mz_enc_cmd_k_i,
    input  wire [15:0] mz_enc_cmd_ncb_i,
    input  wire [15:0] mz_enc_cmd_e_i,
    input  wire [ 3:0] mz_enc_cmd_qm_i,
    input  wire [ 1:0] mz_enc_cmd_rv_i,
    input  wire [63:0] mz_enc_cmd_out_addr_i,
    input  wire [31:0] mz_enc_cmd_bit_offset_i,
    input  wire [ 7:0] mz_enc_cmd_num_cb_i,
    input  wire        mz_enc_cmd_tb_crc24_i,
    input  wire        mz_enc_cmd_cb_crc_i,
    input  wire [ 5:0] mz_enc_cmd_start_byte_i,
    input  wire [10:0] mz_enc_cmd_bytes_i,
    input  wire [ 1:0] mz_enc_cmd_crc_start_i,
    input  wire [ 1:0] mz_enc_cmd_crc_bytes_i,

    // PREEMPTION AND ABORT
    // The scheduler marks the block at the head of the FIFO when it is not to begin: the loader
    // drops it with its beats, or gives the job's skip in its place. A block of an aborted queue is
    // not begun, and waits for its mark.
    input  wire [7:0] mz_jfe_abort_i,
    input  wire       mz_enc_head_dead_i,
    input  wire       mz_enc_head_skip_i,
    input  wire       mz_enc_hold_i,
    output wire       mz_enc_load_pop_o,  // a block command was taken: begun, dropped or skip
    input  wire       mz_enc_core_held_i,

    // BEATS
    input  wire         mz_enc_beat_valid_i,
    output wire         mz_enc_beat_ready_o,
    input  wire [511:0] mz_enc_beat_data_i,
    input  wire         mz_enc_beat_err_i,

    // WORD STORE
    output wire             mz_enc_load_wr_valid_o,
    input  wire             mz_enc_load_wr_ready_i,
    output wire             mz_enc_load_wr_bank_o,
    output wire [      4:0] mz_enc_load_wr_col_o,
    output wire [      1:0] mz_enc_load_wr_pass_o,
    output wire [LANES-1:0] mz_enc_load_wr_data_o,
    input  wire             mz_enc_release_valid_i,
    input  wire             mz_enc_release_bank_i,

    // BLOCKS TO THE CORE
    output wire        mz_enc_meta_valid_o,
    input  wire        mz_enc_meta_ready_i,
    output wire        mz_enc_meta_skip_o,       // no code word
    output wire        mz_enc_meta_end_o,        // with skip: the job ends here, not aborted
    output wire        mz_enc_meta_quiet_o,      // with skip: no header, the read error only
    output wire        mz_enc_meta_bank_o,
    output wire [ 5:0] mz_enc_meta_job_o,
    output wire [ 7:0] mz_enc_meta_cb_o,
    output wire        mz_enc_meta_first_o,
    output wire        mz_enc_meta_last_o,
    output wire        mz_enc_meta_bg_o,
    output wire [ 8:0] mz_enc_meta_zc_o,
    output wire [15:0] mz_enc_meta_kp_o,
    output wire [15:0] mz_enc_meta_k_o,
    output wire [15:0] mz_enc_meta_ncb_o,
    output wire [15:0] mz_enc_meta_e_o,
    output wire [ 3:0] mz_enc_meta_qm_o,
    output wire [ 1:0] mz_enc_meta_rv_o,
    output wire [63:0] mz_enc_meta_out_addr_o,
    output wire [31:0] mz_enc_meta_bit_offset_o,
    output wire [ 7:0] mz_enc_meta_num_cb_o,
    output wire [23:0] mz_enc_meta_tb_crc_o,
    output wire        mz_enc_meta_rd_err_o,

    output wire mz_enc_load_idle_o
);

  localparam integer CMD_W = 226;
  localparam integer QUARTER = 128;

  // COMMAND FIFO
  wire [CMD_W-1:0] cmd_push = {
    mz_enc_cmd_nosched_i,
    mz_enc_cmd_crc_bytes_i,
    mz_enc_cmd_crc_start_i,
    mz_enc_cmd_skip_i,
    mz_enc_cmd_job_i,
    mz_enc_cmd_cb_i,
    mz_enc_cmd_first_i,
    mz_enc_cmd_last_i,
    mz_enc_cmd_slot_i,
    mz_enc_cmd_bg_i,
    mz_enc_cmd_zc_i,
    mz_enc_cmd_kp_i,
    mz_enc_cmd_k_i,
    mz_enc_cmd_ncb_i,
    mz_enc_cmd_e_i,
    mz_enc_cmd_qm_i,
    mz_enc_cmd_rv_i,
    mz_enc_cmd_out_addr_i,
    mz_enc_cmd_bit_offset_i,
    mz_enc_cmd_num_cb_i,
    mz_enc_cmd_tb_crc24_i,
    mz_enc_cmd_cb_crc_i,
    mz_enc_cmd_start_byte_i,
    mz_enc_cmd_bytes_i
  };
  wire [CMD_W-1:0] cmd;
  wire cmd_valid;
  wire cmd_pop;
  wire [2:0] cmd_count;

  mz_fifo #(
      .DEPTH(4),
      .WIDTH(CMD_W)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_enc_cmd_valid_i),
      .push_ready(mz_enc_cmd_ready_o),
      .push_data (cmd_push),
      .pop_valid (cmd_valid),
      .pop_ready (cmd_pop),
      .pop_data  (cmd),
      .count     (cmd_count)
  );

  // Field positions of a command word
  localparam integer C_BYTES = 0;
  localparam integer C_START_BYTE = 11;
  localparam integer C_CB_CRC = 17;
  localparam integer C_TB_CRC24 = 18;
  localparam integer C_NUM_CB = 19;
  localparam integer C_BIT_OFFSET = 27;
  localparam integer C_OUT_ADDR = 59;
  localparam integer C_RV = 123;
  localparam integer C_QM = 125;
  localparam integer C_E = 129;
  localparam integer C_NCB = 145;
  localparam integer C_K = 161;
  localparam integer C_KP = 177;
  localparam integer C_ZC = 193;
  localparam integer C_BG = 202;
  localparam integer C_SLOT = 203;
  localparam integer C_LAST = 204;
  localparam integer C_FIRST = 205;
  localparam integer C_CB = 206;
  localparam integer C_JOB = 214;
  localparam integer C_SKIP = 220;
  localparam integer C_CRC_START = 221;
  localparam integer C_CRC_BYTES = 223;
  localparam integer C_NOSCHED = 225;
  localparam [4:0] BG1_KB = 5'd22;
  localparam [4:0] BG2_KB = 5'd10;

  wire cmd_skip = cmd[C_SKIP];
  wire cmd_slot = cmd[C_SLOT];
  wire cmd_nosched = cmd[C_NOSCHED];
  wire [2:0] cmd_queue = cmd[C_JOB+3+:3];
  wire [8:0] cmd_zc = cmd[C_ZC+:9];
  wire [5:0] cmd_start_byte = cmd[C_START_BYTE+:6];
  wire [10:0] cmd_bytes = cmd[C_BYTES+:11];

  // DROPPED COMMANDS
  reg [4:0] drain_left_q;
  reg drain_skip_q;  // the skip of a dropped block follows its beats
  wire cmd_drop = !cmd_skip && mz_enc_head_dead_i;
  wire cmd_aborted = mz_jfe_abort_i[cmd_queue];
  // Only a block with payload bytes has a read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] cmd_span = {5'd0, cmd_start_byte} + cmd_bytes + 11'd63;  // beats in [10:6]
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] cmd_beats = (cmd_bytes == 11'd0) ? 5'd0 : cmd_span[10:6];

  // The skip given in place of a dead block: its job, index and first flag, as the scheduler forms
  // a skip, and every other field zero
  wire [CMD_W-1:0] skip_cmd = ({CMD_W{1'b0}} | ({{(CMD_W - 1) {1'b0}}, 1'b1} << C_SKIP) |
      ({{(CMD_W - 1) {1'b0}}, 1'b1} << C_LAST) | ({{(CMD_W - 1) {1'b0}}, cmd[C_FIRST]} << C_FIRST) |
      ({{(CMD_W - 6) {1'b0}}, cmd[C_JOB+:6]} << C_JOB) |
      ({{(CMD_W - 8) {1'b0}}, cmd[C_CB+:8]} << C_CB));

  // BLOCK STATE
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_PAYLOAD = 3'd1;  // transport-block bytes
  localparam [2:0] LD_TB_CRC = 3'd2;  // transport-block CRC bytes that fall in the block
  localparam [2:0] LD_CB_CRC = 3'd3;  // CRC24B when C > 1
  localparam [2:0] LD_FILL = 3'd4;  // last partial word and filler words
  localparam [2:0] LD_META = 3'd5;
  localparam [2:0] LD_DRAIN = 3'd6;  // beats of a dropped command

  reg [2:0] state_q;
  reg [CMD_W-1:0] cur_q;
  reg bank_q;
  reg [1:0] full_q;
  reg [1:0] log2p_q;
  reg rd_err_q;
  reg [23:0] tb_crc_q;

  wire cur_skip = cur_q[C_SKIP];
  wire cur_first = cur_q[C_FIRST];
  wire cur_last = cur_q[C_LAST];
  wire cur_slot = cur_q[C_SLOT];
  wire cur_nosched = cur_q[C_NOSCHED];
  wire cur_bg = cur_q[C_BG];
  wire [8:0] cur_zc = cur_q[C_ZC+:9];
  wire cur_tb_crc24 = cur_q[C_TB_CRC24];
  wire cur_cb_crc = cur_q[C_CB_CRC];
  wire [1:0] cur_crc_start = cur_q[C_CRC_START+:2];
  wire [1:0] cur_crc_bytes = cur_q[C_CRC_BYTES+:2];
  wire [4:0] kb = cur_bg ? BG2_KB : BG1_KB;

  // Nothing is taken in the cycle in which the scheduler marks the blocks of slot 0, so the marks
  // cover the whole FIFO. A block of queues 1 to 7 waits while the core holds one that has written
  // no column, so a queue-0 job finds at most one such block ahead of it that it cannot drop. A
  // block that is not scheduled only passes its bytes into the CRCs: it takes no bank and never
  // waits for a column.
  wire cmd_take = (state_q == LD_IDLE) && cmd_valid && !mz_enc_hold_i && (cmd_skip || cmd_drop ||
      (!cmd_aborted && (cmd_nosched || (!full_q[bank_q] && (cmd_slot || !mz_enc_core_held_i)))));
  wire block_take = cmd_take && !cmd_skip && !cmd_drop;

  assign mz_enc_load_pop_o = cmd_take && !cmd_skip;
  wire [1:0] cmd_log2p = ({1'b0, cmd_zc} > 10'd2 * LANES[9:0]) ? 2'd2 :
      ({1'b0, cmd_zc} > LANES[9:0]) ? 2'd1 : 2'd0;

  assign cmd_pop = cmd_take;

  // BYTE ALIGNMENT
  // Quarters of 16 bytes enter a 32-byte window at its fill, the first one trimmed to the start
  // byte, and leave it as chunks of 16 bytes from the bottom.
  reg [511:0] beat_q;
  reg beat_have_q;
  reg [1:0] quarter_q;
  reg first_quarter_q;
  reg [3:0] trim_q;
  reg [10:0] feed_left_q;
  reg [255:0] window_q;
  reg [5:0] window_count_q;
  wire packer_accept;

  wire [QUARTER-1:0] quarter = beat_q[quarter_q*QUARTER+:QUARTER];
  wire [4:0] quarter_bytes = 5'd16 - {1'b0, first_quarter_q ? trim_q : 4'd0};
  wire [4:0] take = (feed_left_q < {6'd0, quarter_bytes}) ? feed_left_q[4:0] : quarter_bytes;
  wire [QUARTER-1:0] quarter_data = quarter >> {first_quarter_q ? trim_q : 4'd0, 3'd0};
  wire [5:0] out_bytes = (window_count_q >= 6'd16) ? 6'd16 : window_count_q;
  wire out_ready = (window_count_q >= 6'd16) ||
      ((feed_left_q == 11'd0) && (window_count_q != 6'd0));
  wire out_fire = (state_q == LD_PAYLOAD) && out_ready && packer_accept;
  wire [5:0] count_after = window_count_q - (out_fire ? out_bytes : 6'd0);
  wire feed_fire = (state_q == LD_PAYLOAD) && beat_have_q && (feed_left_q != 11'd0) &&
      (count_after <= 6'd16);
  wire [10:0] feed_left_after = feed_left_q - {6'd0, take};
  wire beat_used = feed_fire && ((quarter_q == 2'd3) || (feed_left_after == 11'd0));
  wire beat_pop = mz_enc_beat_valid_i && mz_enc_beat_ready_o;
  wire [255:0] window_shifted = out_fire ? (window_q >> QUARTER) : window_q;
  wire [255:0] window_kept = window_shifted & ~({256{1'b1}} << {count_after, 3'd0});
  wire [255:0] window_in = {128'd0, quarter_data} << {count_after[4:0], 3'd0};

  // A beat is taken only into an empty register, which keeps the pop off the window and packer
  // paths at the cost of a cycle per beat.
  assign mz_enc_beat_ready_o = ((state_q == LD_PAYLOAD) && (feed_left_q != 11'd0) && !beat_have_q) ||
      ((state_q == LD_DRAIN) && (drain_left_q != 5'd0));

  // The window count is not cleared when a block is taken, which keeps the take off its path. It
  // is zero then anyway, because the payload state ends only with an empty window.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_have_q     <= 1'b0;
      quarter_q       <= 2'd0;
      first_quarter_q <= 1'b0;
      trim_q          <= 4'd0;
      feed_left_q     <= 11'd0;
      window_count_q  <= 6'd0;
    end else begin
      if (block_take) begin
        quarter_q       <= cmd_start_byte[5:4];
        trim_q          <= cmd_start_byte[3:0];
        first_quarter_q <= 1'b1;
        feed_left_q     <= cmd_bytes;
      end else begin
        if (beat_pop && (state_q == LD_PAYLOAD)) begin
          beat_have_q <= 1'b1;
        end else if (beat_used) begin
          beat_have_q <= 1'b0;
        end
        if (feed_fire) begin
          quarter_q       <= quarter_q + 2'd1;
          first_quarter_q <= 1'b0;
          feed_left_q     <= feed_left_after;
        end
      end
      window_count_q <= count_after + (feed_fire ? {1'b0, take} : 6'd0);
    end
  end

  always @(posedge clk) begin
    if (beat_pop) begin
      beat_q <= mz_enc_beat_data_i;
    end
    window_q <= window_kept | (feed_fire ? window_in : 256'd0);
  end

  // CRC
  reg          first_chunk_q;
  wire         chunk_fire;
  reg  [127:0] chunk;
  reg  [  7:0] chunk_bits;
  wire         crc_pending;
  wire [ 23:0] tb_crc;
  wire [ 23:0] tb_crc_reversed;
  wire [ 23:0] cb_crc_reversed;

  mz_enc_crc u_crc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_enc_crc_slot_i       (cur_slot),
      .mz_enc_crc_first_i      (cur_first),
      .mz_enc_crc_tb_crc24_i   (cur_tb_crc24),
      .mz_enc_crc_cb_crc_i     (cur_cb_crc),
      .mz_enc_crc_chunk_valid_i(chunk_fire),
      .mz_enc_crc_first_chunk_i(first_chunk_q),
      .mz_enc_crc_payload_i    (state_q == LD_PAYLOAD),
      .mz_enc_crc_tb_bytes_i   (state_q == LD_TB_CRC),
      .mz_enc_crc_data_i       (chunk),
      .mz_enc_crc_bits_i       (chunk_bits),
      .mz_enc_crc_pending_o    (crc_pending),
      .mz_enc_crc_tb_o         (tb_crc),
      .mz_enc_crc_tb_reversed_o(tb_crc_reversed),
      .mz_enc_crc_cb_reversed_o(cb_crc_reversed)
  );

  // CHUNKS
  always @(*) begin
    chunk      = window_q[127:0];
    chunk_bits = {out_bytes[4:0], 3'd0};
    case (state_q)
      LD_TB_CRC: begin
        chunk      = {104'd0, tb_crc_reversed >> {cur_crc_start, 3'd0}};
        chunk_bits = {3'd0, cur_crc_bytes, 3'd0};
      end
      LD_CB_CRC: begin
        chunk      = {104'd0, cb_crc_reversed};
        chunk_bits = 8'd24;
      end
      default: begin
        chunk      = window_q[127:0];
        chunk_bits = {out_bytes[4:0], 3'd0};
      end
    endcase
  end

  // A CRC chunk waits until no update is pending, so it reads a final remainder.
  wire crc_chunk_fire = ((state_q == LD_TB_CRC) || (state_q == LD_CB_CRC)) && packer_accept &&
      !crc_pending;

  assign chunk_fire = out_fire || crc_chunk_fire;

  // PACKER
  wire       packing = (state_q == LD_PAYLOAD) || (state_q == LD_TB_CRC) ||
      (state_q == LD_CB_CRC) || (state_q == LD_FILL);
  wire emit;
  wire [4:0] words;
  wire word_free;
  wire word_valid;

  mz_enc_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mz_enc_pack_clear_i      (cmd_take),
      .mz_enc_pack_zc_i         (cur_zc),
      .mz_enc_pack_log2p_i      (log2p_q),
      .mz_enc_pack_kb_i         (kb),
      .mz_enc_pack_active_i     (packing),
      .mz_enc_pack_fill_i       (state_q == LD_FILL),
      .mz_enc_pack_chunk_valid_i(chunk_fire),
      .mz_enc_pack_chunk_ready_o(packer_accept),
      .mz_enc_pack_chunk_data_i (chunk),
      .mz_enc_pack_chunk_bits_i (chunk_bits),
      .mz_enc_pack_emit_o       (emit),
      .mz_enc_pack_words_o      (words),
      .mz_enc_pack_free_o       (word_free),
      .mz_enc_pack_wr_valid_o   (word_valid),
      .mz_enc_pack_wr_ready_i   (mz_enc_load_wr_ready_i || cur_nosched),
      .mz_enc_pack_wr_col_o     (mz_enc_load_wr_col_o),
      .mz_enc_pack_wr_pass_o    (mz_enc_load_wr_pass_o),
      .mz_enc_pack_wr_data_o    (mz_enc_load_wr_data_o)
  );

  assign mz_enc_load_wr_valid_o = word_valid && !cur_nosched;
  assign mz_enc_load_wr_bank_o  = bank_q;

  // BLOCK SEQUENCE
  wire payload_done = (feed_left_q == 11'd0) && (window_count_q == 6'd0);
  wire meta_fire = mz_enc_meta_valid_o && mz_enc_meta_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= LD_IDLE;
      cur_q         <= {CMD_W{1'b0}};
      bank_q        <= 1'b0;
      full_q        <= 2'b00;
      log2p_q       <= 2'd0;
      rd_err_q      <= 1'b0;
      tb_crc_q      <= 24'd0;
      first_chunk_q <= 1'b0;
    end else begin
      if (mz_enc_release_valid_i) begin
        full_q[mz_enc_release_bank_i] <= 1'b0;
      end
      if (beat_pop && mz_enc_beat_err_i && (state_q == LD_PAYLOAD)) begin
        rd_err_q <= 1'b1;
      end
      if (chunk_fire) begin
        first_chunk_q <= 1'b0;
      end
      case (state_q)
        LD_IDLE: begin
          if (cmd_take && cmd_drop) begin
            state_q <= LD_DRAIN;
            if (mz_enc_head_skip_i) begin
              cur_q    <= skip_cmd;
              rd_err_q <= 1'b0;
              tb_crc_q <= 24'd0;
            end
          end else if (cmd_take) begin
            cur_q         <= cmd;
            log2p_q       <= cmd_log2p;
            rd_err_q      <= 1'b0;
            tb_crc_q      <= 24'd0;
            first_chunk_q <= 1'b1;
            state_q       <= cmd_skip ? LD_META : LD_PAYLOAD;
          end
        end
        LD_PAYLOAD: begin
          if (payload_done) begin
            state_q <= (cur_crc_bytes != 2'd0) ? LD_TB_CRC : cur_nosched ? LD_META :
                cur_cb_crc ? LD_CB_CRC : LD_FILL;
          end
        end
        LD_TB_CRC: begin
          if (crc_chunk_fire) begin
            if (cur_last) begin
              tb_crc_q <= cur_tb_crc24 ? tb_crc : {8'd0, tb_crc[15:0]};
            end
            state_q <= cur_nosched ? LD_META : cur_cb_crc ? LD_CB_CRC : LD_FILL;
          end
        end
        LD_CB_CRC: begin
          if (crc_chunk_fire) begin
            state_q <= LD_FILL;
          end
        end
        LD_DRAIN: begin
          if (drain_left_q == 5'd0) begin
            state_q <= drain_skip_q ? LD_META : LD_IDLE;
          end
        end
        LD_FILL: begin
          if ((words == kb) && word_free && !emit) begin
            state_q <= LD_META;
          end
        end
        default: begin
          if (meta_fire) begin
            state_q <= LD_IDLE;
            if (!cur_skip && !cur_nosched) begin
              full_q[bank_q] <= 1'b1;
              bank_q         <= !bank_q;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left_q <= 5'd0;
      drain_skip_q <= 1'b0;
    end else begin
      if (cmd_take && cmd_drop) begin
        drain_left_q <= cmd_beats;
        drain_skip_q <= mz_enc_head_skip_i;
      end else if (beat_pop && (state_q == LD_DRAIN)) begin
        drain_left_q <= drain_left_q - 5'd1;
      end
    end
  end

  // BLOCKS TO THE CORE
  assign mz_enc_meta_valid_o      = (state_q == LD_META) && !word_valid;
  assign mz_enc_meta_skip_o       = cur_skip || cur_nosched;
  assign mz_enc_meta_end_o        = cur_nosched && cur_last;
  assign mz_enc_meta_quiet_o      = cur_nosched && !cur_last;
  assign mz_enc_meta_bank_o       = bank_q;
  assign mz_enc_meta_job_o        = cur_q[C_JOB+:6];
  assign mz_enc_meta_cb_o         = cur_q[C_CB+:8];
  assign mz_enc_meta_first_o      = cur_first;
  assign mz_enc_meta_last_o       = cur_last;
  assign mz_enc_meta_bg_o         = cur_bg;
  assign mz_enc_meta_zc_o         = cur_zc;
  assign mz_enc_meta_kp_o         = cur_q[C_KP+:16];
  assign mz_enc_meta_k_o          = cur_q[C_K+:16];
  assign mz_enc_meta_ncb_o        = cur_q[C_NCB+:16];
  assign mz_enc_meta_e_o          = cur_q[C_E+:16];
  assign mz_enc_meta_qm_o         = cur_q[C_QM+:4];
  assign mz_enc_meta_rv_o         = cur_q[C_RV+:2];
  assign mz_enc_meta_out_addr_o   = cur_q[C_OUT_ADDR+:64];
  assign mz_enc_meta_bit_offset_o = cur_q[C_BIT_OFFSET+:32];
  assign mz_enc_meta_num_cb_o     = cur_q[C_NUM_CB+:8];
  assign mz_enc_meta_tb_crc_o     = tb_crc_q;
  assign mz_enc_meta_rd_err_o     = rd_err_q;

  assign mz_enc_load_idle_o       = (state_q == LD_IDLE) && (cmd_count == 3'd0) && !word_valid;

endmodule
