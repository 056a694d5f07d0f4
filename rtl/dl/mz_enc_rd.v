// Encoder input reads: requests within the room of a 32-beat FIFO, which takes every beat at once.
module mz_enc_rd (
    input wire clk,
    input wire rst_n,

    // BLOCK READS
    input  wire        mz_enc_req_valid_i,
    output wire        mz_enc_req_ready_o,
    input  wire [63:0] mz_enc_req_base_i,    // 64-byte aligned
    input  wire [17:0] mz_enc_req_offset_i,  // beats past the base
    input  wire [ 4:0] mz_enc_req_beats_i,

    // DMA READ CLIENT
    output reg          mz_enc_rdreq_valid_o,
    input  wire         mz_dma_rdreq_ready_i,
    output reg  [ 63:0] mz_enc_rdreq_addr_o,
    output reg  [ 15:0] mz_enc_rdreq_beats_o,
    input  wire         mz_dma_rd_valid_i,
    output wire         mz_enc_rd_ready_o,
    input  wire [511:0] mz_dma_rd_data_i,
    input  wire         mz_dma_rd_err_i,

    // BEATS
    output wire         mz_enc_beat_valid_o,
    input  wire         mz_enc_beat_ready_i,
    output wire [511:0] mz_enc_beat_data_o,
    output wire         mz_enc_beat_err_o,

    output wire mz_enc_rd_idle_o
);

  localparam integer DEPTH = 32;
  localparam integer ROOM_W = 6;

  // ADDRESS
  // The 64-bit sum is split over two stages: the low 32 bits with their carry, then the upper half.
  reg               split_valid_q;
  reg  [      31:0] split_low_q;
  reg               split_carry_q;
  reg  [      31:0] split_high_q;
  reg  [       4:0] split_beats_q;
  wire [      32:0] low_sum = {1'b0, mz_enc_req_base_i[31:0]} + {9'd0, mz_enc_req_offset_i, 6'd0};
  wire              out_free = !mz_enc_rdreq_valid_o || mz_dma_rdreq_ready_i;

  // ROOM
  // Beats already asked for count against the FIFO, so a beat always finds a place.
  reg  [ROOM_W-1:0] reserved_q;
  wire              beat_pop = mz_enc_beat_valid_o && mz_enc_beat_ready_i;
  wire              req_fire = mz_enc_req_valid_i && mz_enc_req_ready_o;
  wire [  ROOM_W:0] reserved_after = {1'b0, reserved_q} + {2'd0, mz_enc_req_beats_i};

  assign mz_enc_req_ready_o = (!split_valid_q || out_free) && (reserved_after <= DEPTH[ROOM_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q           <= {ROOM_W{1'b0}};
      split_valid_q        <= 1'b0;
      mz_enc_rdreq_valid_o <= 1'b0;
    end else begin
      reserved_q <= reserved_q + (req_fire ? {1'b0, mz_enc_req_beats_i} : {ROOM_W{1'b0}}) -
          {{(ROOM_W - 1) {1'b0}}, beat_pop};
      if (req_fire) begin
        split_valid_q <= 1'b1;
      end else if (out_free) begin
        split_valid_q <= 1'b0;
      end
      if (out_free) begin
        mz_enc_rdreq_valid_o <= split_valid_q;
      end
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      split_low_q   <= low_sum[31:0];
      split_carry_q <= low_sum[32];
      split_high_q  <= mz_enc_req_base_i[63:32];
      split_beats_q <= mz_enc_req_beats_i;
    end
    if (out_free && split_valid_q) begin
      mz_enc_rdreq_addr_o  <= {split_high_q + {31'd0, split_carry_q}, split_low_q};
      mz_enc_rdreq_beats_o <= {11'd0, split_beats_q};
    end
  end

  // BEAT FIFO
  wire fifo_push_ready;
  wire [ROOM_W-1:0] fifo_count;

  mz_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(513)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_dma_rd_valid_i),
      .push_ready(fifo_push_ready),
      .push_data ({mz_dma_rd_err_i, mz_dma_rd_data_i}),
      .pop_valid (mz_enc_beat_valid_o),
      .pop_ready (mz_enc_beat_ready_i),
      .pop_data  ({mz_enc_beat_err_o, mz_enc_beat_data_o}),
      .count     (fifo_count)
  );

  assign mz_enc_rd_ready_o = fifo_push_ready;
  assign mz_enc_rd_idle_o  = (reserved_q == {ROOM_W{1'b0}}) && (fifo_count == {ROOM_W{1'b0}}) &&
      !split_valid_q && !mz_enc_rdreq_valid_o;

endmodule
