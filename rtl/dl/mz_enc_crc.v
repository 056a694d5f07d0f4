// Encoder CRCs: the transport-block CRC of each slot and the code-block CRC24B over loaded chunks.
module mz_enc_crc (
    input wire clk,
    input wire rst_n,

    // CODE BLOCK
    input wire mz_enc_crc_slot_i,      // transport-block CRC slot of the job
    input wire mz_enc_crc_first_i,     // first block of the transport block
    input wire mz_enc_crc_tb_crc24_i,  // 1 CRC24A, 0 CRC16
    input wire mz_enc_crc_cb_crc_i,    // the block carries a CRC24B

    // CHUNKS
    input wire         mz_enc_crc_chunk_valid_i,
    input wire         mz_enc_crc_first_chunk_i,
    input wire         mz_enc_crc_payload_i,      // the chunk holds transport-block bytes
    input wire         mz_enc_crc_tb_bytes_i,     // the chunk holds transport-block CRC bytes
    input wire [127:0] mz_enc_crc_data_i,
    input wire [  7:0] mz_enc_crc_bits_i,

    // REMAINDERS
    output wire        mz_enc_crc_pending_o,      // a chunk has not reached the CRCs yet
    output wire [23:0] mz_enc_crc_tb_o,           // remainder of the slot
    output wire [23:0] mz_enc_crc_tb_reversed_o,  // first bit sent at bit 0
    output wire [23:0] mz_enc_crc_cb_reversed_o
);

  `include "mz_defs.vh"

  // A chunk reaches the CRCs a cycle after the packer takes it, which keeps the chunk select off
  // the CRC paths.
  reg  [  1:0] tb_clear_q;
  reg  [  1:0] tb_valid_q;
  reg  [  1:0] tb_poly_q;
  reg          cb_clear_q;
  reg          cb_valid_q;
  reg  [127:0] data_q;
  reg  [  7:0] bits_q;
  wire [ 47:0] tb_values;  // slot s at [24 s +: 24]
  wire [ 23:0] cb_value;
  wire [ 23:0] tb_crc = mz_enc_crc_slot_i ? tb_values[47:24] : tb_values[23:0];
  wire         payload_fire = mz_enc_crc_chunk_valid_i && mz_enc_crc_payload_i;
  wire [  1:0] slot_select = mz_enc_crc_slot_i ? 2'b10 : 2'b01;
  genvar bit_index;
  genvar slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_clear_q <= 2'b00;
      tb_valid_q <= 2'b00;
      cb_clear_q <= 1'b0;
      cb_valid_q <= 1'b0;
    end else begin
      tb_clear_q <= {2{payload_fire && mz_enc_crc_first_chunk_i && mz_enc_crc_first_i}} &
          slot_select;
      tb_valid_q <= {2{payload_fire}} & slot_select;
      cb_clear_q <= mz_enc_crc_chunk_valid_i && mz_enc_crc_first_chunk_i;
      cb_valid_q <= mz_enc_crc_chunk_valid_i && mz_enc_crc_cb_crc_i &&
          (mz_enc_crc_payload_i || mz_enc_crc_tb_bytes_i);
    end
  end

  always @(posedge clk) begin
    tb_poly_q <= mz_enc_crc_tb_crc24_i ? MZ_CRC_24A : MZ_CRC_16;
    data_q    <= mz_enc_crc_data_i;
    bits_q    <= mz_enc_crc_bits_i;
  end

  // CRC UNITS
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_tb_crc
      mz_crc u_tb_crc (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (tb_clear_q[slot]),
          .valid   (tb_valid_q[slot]),
          .poly_sel(tb_poly_q),
          .data    (data_q),
          .nbits   (bits_q),
          .crc     (tb_values[slot*24+:24])
      );
    end
  endgenerate

  mz_crc u_cb_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (cb_clear_q),
      .valid   (cb_valid_q),
      .poly_sel(MZ_CRC_24B),
      .data    (data_q),
      .nbits   (bits_q),
      .crc     (cb_value)
  );

  // BIT ORDER
  generate
    for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin : g_reverse
      assign mz_enc_crc_tb_reversed_o[bit_index] = (bit_index < 16) ?
          (mz_enc_crc_tb_crc24_i ? tb_crc[23-bit_index] : tb_crc[15-bit_index]) :
          (mz_enc_crc_tb_crc24_i && tb_crc[23-bit_index]);
      assign mz_enc_crc_cb_reversed_o[bit_index] = cb_value[23-bit_index];
    end
  endgenerate

  assign mz_enc_crc_pending_o = (tb_valid_q != 2'b00) || cb_valid_q;
  assign mz_enc_crc_tb_o      = tb_crc;

endmodule
