// HARQ hazard tracker: the areas of HARQ write-backs still in flight.
module mz_dma_hz #(
    parameter ENTRIES = 4,
    parameter BEAT_W = 58  // byte address bits above the 64-byte beat, never overridden
) (
    input  wire                      clk,
    input  wire                      rst_n,

    // OPEN
    input  wire                      mz_dma_hz_valid_i,
    output wire                      mz_dma_hz_ready_o,
    input  wire [              63:0] mz_dma_hz_addr_i,
    input  wire [              15:0] mz_dma_hz_bytes_i,
    input  wire [              15:0] mz_dma_hz_tag_i,

    // CLOSE
    input  wire                      mz_dma_hz_close_valid_i,
    input  wire [              15:0] mz_dma_hz_close_tag_i,

    // ENTRIES
    output wire [       ENTRIES-1:0] mz_dma_hz_open_o,
    output wire [ENTRIES*BEAT_W-1:0] mz_dma_hz_base_o,
    output wire [ENTRIES*BEAT_W-1:0] mz_dma_hz_end_o,
    output wire [       ENTRIES-1:0] mz_dma_hz_close_o,
    output wire                      mz_dma_hz_idle_o
);

  localparam TAG_W = 16;
  localparam AREA_W = 11;  // area length in beats, up to 1024
  localparam HALF_W = BEAT_W / 2;  // area end is added in two halves

  reg  [ENTRIES-1:0] open_q;
  wire [ENTRIES-1:0] close_hit;
  reg  [ENTRIES-1:0] alloc;

  // The area is rounded up to whole beats, the same rounding as the HARQ stride.
  wire [ AREA_W-1:0] area_beats = {1'b0, mz_dma_hz_bytes_i[15:6]} +
      {{(AREA_W - 1) {1'b0}}, |mz_dma_hz_bytes_i[5:0]};
  wire               open_fire = mz_dma_hz_valid_i && !(&open_q);

  // ALLOCATION
  integer slot;
  always @(*) begin
    alloc = {ENTRIES{1'b0}};
    for (slot = ENTRIES - 1; slot >= 0; slot = slot - 1) begin
      if (!open_q[slot]) begin
        alloc = {ENTRIES{1'b0}};
        alloc[slot] = open_fire;
      end
    end
  end

  // ENTRIES
  // The end of an area is formed in two cycles after the entry opens. A read compares ranges three
  // cycles after it takes its snapshot of the open entries, so it never sees a stale end.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg [ TAG_W-1:0] tag_q;
      reg [BEAT_W-1:0] base_q;
      reg [AREA_W-1:0] beats_q;
      reg [  HALF_W:0] end_low_q;
      reg [BEAT_W-1:0] end_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_q   <= {TAG_W{1'b0}};
          base_q  <= {BEAT_W{1'b0}};
          beats_q <= {AREA_W{1'b0}};
          end_low_q <= {(HALF_W + 1) {1'b0}};
          end_q   <= {BEAT_W{1'b0}};
        end else begin
          if (alloc[entry]) begin
            tag_q   <= mz_dma_hz_tag_i;
            base_q  <= mz_dma_hz_addr_i[63:64-BEAT_W];
            beats_q <= area_beats;
          end
          end_low_q <= {1'b0, base_q[HALF_W-1:0]} + {{(HALF_W + 1 - AREA_W) {1'b0}}, beats_q};
          end_q <= {
            base_q[BEAT_W-1:HALF_W] + {{(BEAT_W - HALF_W - 1) {1'b0}}, end_low_q[HALF_W]},
            end_low_q[HALF_W-1:0]
          };
        end
      end

      assign close_hit[entry] = open_q[entry] && mz_dma_hz_close_valid_i &&
          (tag_q == mz_dma_hz_close_tag_i);
      assign mz_dma_hz_base_o[entry*BEAT_W+:BEAT_W] = base_q;
      assign mz_dma_hz_end_o[entry*BEAT_W+:BEAT_W] = end_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {ENTRIES{1'b0}};
    end else begin
      open_q <= (open_q & ~close_hit) | alloc;
    end
  end

  assign mz_dma_hz_ready_o = !(&open_q);
  assign mz_dma_hz_open_o  = open_q;
  assign mz_dma_hz_close_o = close_hit;
  assign mz_dma_hz_idle_o  = !(|open_q);

  wire unused = |mz_dma_hz_addr_i[5:0];  // areas are beat aligned

endmodule
