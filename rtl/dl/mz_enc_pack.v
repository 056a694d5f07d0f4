// Encoder word packer: loaded chunks built into Zc-bit words and written to the store by pass.
module mz_enc_pack #(
    parameter integer LANES = 384
) (
    input wire clk,
    input wire rst_n,

    // CODE BLOCK
    input wire       mz_enc_pack_clear_i,    // a block is taken
    input wire [8:0] mz_enc_pack_zc_i,
    input wire [1:0] mz_enc_pack_log2p_i,
    input wire [4:0] mz_enc_pack_kb_i,       // words of the block
    input wire       mz_enc_pack_active_i,   // the block is being loaded
    input wire       mz_enc_pack_fill_i,     // the last partial word and filler words are due

    // CHUNKS
    input  wire         mz_enc_pack_chunk_valid_i,  // taken only while ready
    output wire         mz_enc_pack_chunk_ready_o,
    input  wire [127:0] mz_enc_pack_chunk_data_i,
    input  wire [  7:0] mz_enc_pack_chunk_bits_i,

    // WORDS
    output wire       mz_enc_pack_emit_o,   // a word leaves the accumulator
    output wire [4:0] mz_enc_pack_words_o,  // words emitted in the block
    output wire       mz_enc_pack_free_o,   // the word register can take a word

    // WORD STORE
    output wire             mz_enc_pack_wr_valid_o,
    input  wire             mz_enc_pack_wr_ready_i,
    output wire [      4:0] mz_enc_pack_wr_col_o,
    output wire [      1:0] mz_enc_pack_wr_pass_o,
    output wire [LANES-1:0] mz_enc_pack_wr_data_o
);

  localparam integer COL_BITS = 384;
  localparam integer MAX_PASSES = COL_BITS / LANES;
  localparam integer PASS_W = (MAX_PASSES == 4) ? 2 : (MAX_PASSES == 2) ? 1 : 0;
  localparam integer ACC_W = 512;

  // ACCUMULATOR
  // Chunks build Zc-bit words from bit 0 up. A cycle either takes a chunk or gives a word.
  wire [        8:0] zc = mz_enc_pack_zc_i;
  wire               chunk_fire = mz_enc_pack_chunk_valid_i;
  wire [        7:0] chunk_bits = mz_enc_pack_chunk_bits_i;
  reg  [  ACC_W-1:0] acc_q;
  reg  [        9:0] fill_q;
  reg  [        4:0] words_q;
  wire               word_free;
  wire [      127:0] chunk_kept = mz_enc_pack_chunk_data_i & ~({128{1'b1}} << chunk_bits);
  reg                full_word_q;  // fill_q >= Zc, kept in a register to shorten the chunk paths
  wire               full_word = full_word_q;
  wire               emit = mz_enc_pack_active_i && word_free &&
      (full_word || (mz_enc_pack_fill_i && (words_q != mz_enc_pack_kb_i)));
  wire [COL_BITS-1:0] zc_mask = ~({COL_BITS{1'b1}} << zc);
  reg  [        9:0] fill_next;

  always @(*) begin
    fill_next = fill_q;
    if (emit) begin
      fill_next = full_word ? fill_q - {1'b0, zc} : 10'd0;
    end else if (chunk_fire) begin
      fill_next = fill_q + {2'd0, chunk_bits};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 10'd0;
      full_word_q <= 1'b0;
      words_q     <= 5'd0;
    end else if (mz_enc_pack_clear_i) begin
      fill_q      <= 10'd0;
      full_word_q <= 1'b0;
      words_q     <= 5'd0;
    end else begin
      fill_q      <= fill_next;
      full_word_q <= (fill_next >= {1'b0, zc});
      if (emit) begin
        words_q <= words_q + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (mz_enc_pack_clear_i) begin
      acc_q <= {ACC_W{1'b0}};
    end else if (emit) begin
      acc_q <= acc_q >> zc;
    end else if (chunk_fire) begin
      acc_q <= acc_q | ({384'd0, chunk_kept} << fill_q);
    end
  end

  // WORD WRITES
  // Pass p of a word holds its bits i P + p in lane i.
  reg                 word_valid_q;
  reg  [COL_BITS-1:0] word_q;
  reg  [         4:0] word_col_q;
  reg  [         1:0] pass_q;
  wire                last_pass = (pass_q == ((2'd1 << mz_enc_pack_log2p_i) - 2'd1));
  wire                word_write = word_valid_q && mz_enc_pack_wr_ready_i;

  wire [ 4*LANES-1:0] spread_words;  // spread s at [LANES s +: LANES]
  genvar spread;
  genvar lane;

  assign word_free = !word_valid_q || (word_write && last_pass);

  generate
    for (spread = 0; spread < 4; spread = spread + 1) begin : g_spread
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if ((spread == 0) && (PASS_W >= 0)) begin : g_one
          assign spread_words[spread*LANES+lane] = word_q[lane];
        end else if ((spread == 1) && (PASS_W >= 1)) begin : g_two
          assign spread_words[spread*LANES+lane] = pass_q[0] ? word_q[2*lane+1] : word_q[2*lane];
        end else if ((spread == 2) && (PASS_W >= 2)) begin : g_four
          wire [3:0] candidates = word_q[4*lane+:4];
          assign spread_words[spread*LANES+lane] = candidates[pass_q];
        end else begin : g_zero
          assign spread_words[spread*LANES+lane] = 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      pass_q       <= 2'd0;
    end else begin
      if (emit) begin
        word_valid_q <= 1'b1;
        pass_q       <= 2'd0;
      end else if (word_write) begin
        word_valid_q <= !last_pass;
        pass_q       <= pass_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      word_q     <= acc_q[COL_BITS-1:0] & zc_mask;
      word_col_q <= words_q;
    end
  end

  assign mz_enc_pack_chunk_ready_o = !full_word;
  assign mz_enc_pack_emit_o        = emit;
  assign mz_enc_pack_words_o       = words_q;
  assign mz_enc_pack_free_o        = word_free;
  assign mz_enc_pack_wr_valid_o    = word_valid_q;
  assign mz_enc_pack_wr_col_o      = word_col_q;
  assign mz_enc_pack_wr_pass_o     = pass_q;
  assign mz_enc_pack_wr_data_o     = spread_words[mz_enc_pack_log2p_i*LANES+:LANES];

endmodule
