// Request register and burst splitter of one DMA client, with the optional HARQ hazard hold.
module mz_dma_split #(
    parameter SIDE_W = 1,  // client fields carried with every burst
    parameter HZ_EN = 0,  // hold first requests behind overlapping hazard entries
    parameter HZ_N = 4,  // hazard entries
    parameter BEAT_W = 58  // byte address bits above the 64-byte beat, never overridden
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // CLIENT REQUEST
    input  wire                   mz_dma_req_valid_i,
    output wire                   mz_dma_req_ready_o,
    input  wire [           63:0] mz_dma_req_addr_i,
    input  wire [           15:0] mz_dma_req_beats_i,
    input  wire                   mz_dma_req_first_i,
    input  wire [           15:0] mz_dma_req_area_i,  // beats the hazard snapshot covers
    input  wire [     SIDE_W-1:0] mz_dma_req_side_i,

    // HAZARD ENTRIES
    input  wire [       HZ_N-1:0] mz_dma_hz_open_i,
    input  wire [HZ_N*BEAT_W-1:0] mz_dma_hz_base_i,
    input  wire [HZ_N*BEAT_W-1:0] mz_dma_hz_end_i,
    input  wire [       HZ_N-1:0] mz_dma_hz_close_i,

    // BURST
    output wire                   mz_dma_burst_valid_o,
    input  wire                   mz_dma_burst_take_i,
    output wire [           63:0] mz_dma_burst_addr_o,
    output wire [            6:0] mz_dma_burst_beats_o,
    output wire                   mz_dma_burst_last_o,
    output wire [     SIDE_W-1:0] mz_dma_burst_side_o,
    output wire                   mz_dma_split_idle_o
);

  localparam BEATS_W = 16;
  localparam LEN_W = 7;
  localparam PAGE_BEATS = 64;  // 4 KB
  localparam PAGE_W = 6;
  localparam PAGE_LOW_W = (BEAT_W - PAGE_W) / 2;
  localparam PAGE_HIGH_W = BEAT_W - PAGE_W - PAGE_LOW_W;
  localparam [LEN_W-1:0] PAGE_LEN = PAGE_BEATS[LEN_W-1:0];
  localparam HALF_W = BEAT_W / 2;  // range end is added in two halves
  localparam [1:0] STEP_NONE = 2'd0;
  localparam [1:0] STEP_COMPARE = 2'd1;
  localparam [1:0] STEP_END_HIGH = 2'd2;
  localparam [1:0] STEP_END_LOW = 2'd3;

  // PENDING REQUEST
  reg                 pend_valid_q;
  reg  [  BEAT_W-1:0] pend_addr_q;
  reg  [ BEATS_W-1:0] pend_beats_q;
  reg  [  SIDE_W-1:0] pend_side_q;
  reg  [         1:0] pend_step_q;
  reg  [    HZ_N-1:0] pend_mask_q;

  reg                 act_valid_q;
  reg  [  BEAT_W-1:0] act_addr_q;
  reg  [ BEATS_W-1:0] act_left_q;
  reg  [  SIDE_W-1:0] act_side_q;
  reg  [    HZ_N-1:0] act_mask_q;
  reg  [   LEN_W-1:0] act_beats_q;  // length of the next burst
  reg                 act_last_q;  // the next burst ends the request

  wire                req_fire = mz_dma_req_valid_i && !pend_valid_q;
  wire                snapshot = (HZ_EN != 0) && mz_dma_req_first_i;

  // BURST SIZE
  // A burst runs to the end of the request or of the 4 KB page, whichever is first. A request that
  // goes on after a burst therefore always continues at the next page. The size of the next burst
  // is registered so that the page arithmetic stays off the arbitration path.
  wire [   LEN_W-1:0] load_page_left = PAGE_LEN - {1'b0, pend_addr_q[PAGE_W-1:0]};
  wire                load_last = (pend_beats_q <= {{(BEATS_W - LEN_W) {1'b0}}, load_page_left});
  wire [   LEN_W-1:0] load_beats = load_last ? pend_beats_q[LEN_W-1:0] : load_page_left;
  wire [ BEATS_W-1:0] left_after = act_left_q - {{(BEATS_W - LEN_W) {1'b0}}, act_beats_q};
  wire                next_last = (left_after <= {{(BEATS_W - LEN_W) {1'b0}}, PAGE_LEN});
  wire [   LEN_W-1:0] next_beats = next_last ? left_after[LEN_W-1:0] : PAGE_LEN;
  wire                held = |act_mask_q;
  wire                burst_fire = mz_dma_burst_take_i && act_valid_q && !held;
  wire                pend_ready = pend_valid_q && (pend_step_q == STEP_NONE);
  wire                fire_load = pend_ready && act_last_q;
  wire                hold_load = pend_ready && !act_valid_q;
  wire                act_load = burst_fire ? fire_load : hold_load;

  // NEXT PAGE
  // The page number is incremented in two halves, the high one chosen by the carry of the low one,
  // because synthesis builds one 52-bit increment as a chain too slow for the clock.
  wire [ PAGE_LOW_W-1:0] page_low = act_addr_q[PAGE_W+:PAGE_LOW_W];
  wire [PAGE_HIGH_W-1:0] page_high = act_addr_q[BEAT_W-1-:PAGE_HIGH_W];
  wire                   page_carry = &page_low;
  wire [ PAGE_LOW_W-1:0] page_low_next = page_low + 1'b1;
  wire [PAGE_HIGH_W-1:0] page_high_next = page_carry ? page_high + 1'b1 : page_high;

  // HAZARD SNAPSHOT
  // The range compared is the area given with the first request, which is the whole HARQ area of
  // the block and usually longer than the request itself. Later requests of the block need no mask
  // of their own, because they cannot load until the held first request has issued its last burst.
  wire [    HZ_N-1:0] overlap;

  generate
    if (HZ_EN != 0) begin : g_hz
      reg  [HZ_N-1:0] pend_open_q;  // entries open when the request was taken
      reg  [BEATS_W-1:0] pend_area_q;
      reg  [HALF_W:0] pend_end_low_q;
      reg  [BEAT_W-1:0] pend_end_q;
      genvar entry;

      for (entry = 0; entry < HZ_N; entry = entry + 1) begin : g_cmp
        wire [BEAT_W-1:0] base = mz_dma_hz_base_i[entry*BEAT_W+:BEAT_W];
        wire [BEAT_W-1:0] last = mz_dma_hz_end_i[entry*BEAT_W+:BEAT_W];
        assign overlap[entry] = pend_open_q[entry] && (base < pend_end_q) && (pend_addr_q < last);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_open_q    <= {HZ_N{1'b0}};
          pend_area_q    <= {BEATS_W{1'b0}};
          pend_end_low_q <= {(HALF_W + 1) {1'b0}};
          pend_end_q     <= {BEAT_W{1'b0}};
        end else begin
          if (req_fire) begin
            pend_open_q <= snapshot ? (mz_dma_hz_open_i & ~mz_dma_hz_close_i) : {HZ_N{1'b0}};
            pend_area_q <= mz_dma_req_area_i;
          end else begin
            pend_open_q <= pend_open_q & ~mz_dma_hz_close_i;
          end
          if (pend_step_q == STEP_END_LOW) begin
            pend_end_low_q <= {1'b0, pend_addr_q[HALF_W-1:0]} +
                {{(HALF_W + 1 - BEATS_W) {1'b0}}, pend_area_q};
          end
          if (pend_step_q == STEP_END_HIGH) begin
            pend_end_q <= {
              pend_addr_q[BEAT_W-1:HALF_W] + {{(BEAT_W - HALF_W - 1) {1'b0}}, pend_end_low_q[HALF_W]},
              pend_end_low_q[HALF_W-1:0]
            };
          end
        end
      end
    end else begin : g_no_hz
      wire unused_hz = |{mz_dma_hz_open_i, mz_dma_hz_base_i, mz_dma_hz_end_i, mz_dma_req_area_i};
      assign overlap = {HZ_N{1'b0}};
    end
  endgenerate

  // PENDING STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_addr_q  <= {BEAT_W{1'b0}};
      pend_beats_q <= {BEATS_W{1'b0}};
      pend_side_q  <= {SIDE_W{1'b0}};
      pend_step_q  <= STEP_NONE;
      pend_mask_q  <= {HZ_N{1'b0}};
    end else begin
      if (req_fire) begin
        pend_valid_q <= 1'b1;
        pend_addr_q  <= mz_dma_req_addr_i[63:64-BEAT_W];
        pend_beats_q <= mz_dma_req_beats_i;
        pend_side_q  <= mz_dma_req_side_i;
        pend_step_q  <= snapshot ? STEP_END_LOW : STEP_NONE;
        pend_mask_q  <= {HZ_N{1'b0}};
      end else begin
        if (act_load) begin
          pend_valid_q <= 1'b0;
        end
        if (pend_step_q != STEP_NONE) begin
          pend_step_q <= pend_step_q - 2'd1;
        end
        if (pend_step_q == STEP_COMPARE) begin
          pend_mask_q <= overlap & ~mz_dma_hz_close_i;
        end else begin
          pend_mask_q <= pend_mask_q & ~mz_dma_hz_close_i;
        end
      end
    end
  end

  // ACTIVE REQUEST
  // A zero-beat request is consumed without a burst. The take arrives late from the arbiter, so
  // each field is chosen both for a burst that fires and for none, and the take selects last.
  wire                load_valid = (pend_beats_q != {BEATS_W{1'b0}});
  wire [  BEAT_W-1:0] step_addr = {page_high_next, page_low_next, {PAGE_W{1'b0}}};

  wire                fire_valid = fire_load ? load_valid : !act_last_q;
  wire [  BEAT_W-1:0] fire_addr = fire_load ? pend_addr_q : act_last_q ? act_addr_q : step_addr;
  wire [ BEATS_W-1:0] fire_left = fire_load ? pend_beats_q : act_last_q ? act_left_q : left_after;
  wire [  SIDE_W-1:0] fire_side = fire_load ? pend_side_q : act_side_q;
  wire [   LEN_W-1:0] fire_beats = fire_load ? load_beats : act_last_q ? act_beats_q : next_beats;
  wire                fire_last = fire_load ? load_last : act_last_q || next_last;

  wire                hold_valid = hold_load ? load_valid : act_valid_q;
  wire [  BEAT_W-1:0] hold_addr = hold_load ? pend_addr_q : act_addr_q;
  wire [ BEATS_W-1:0] hold_left = hold_load ? pend_beats_q : act_left_q;
  wire [  SIDE_W-1:0] hold_side = hold_load ? pend_side_q : act_side_q;
  wire [   LEN_W-1:0] hold_beats = hold_load ? load_beats : act_beats_q;
  wire                hold_last = hold_load ? load_last : act_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q <= 1'b0;
      act_addr_q  <= {BEAT_W{1'b0}};
      act_left_q  <= {BEATS_W{1'b0}};
      act_side_q  <= {SIDE_W{1'b0}};
      act_mask_q  <= {HZ_N{1'b0}};
      act_beats_q <= {LEN_W{1'b0}};
      act_last_q  <= 1'b0;
    end else begin
      act_valid_q <= burst_fire ? fire_valid : hold_valid;
      act_addr_q  <= burst_fire ? fire_addr : hold_addr;
      act_left_q  <= burst_fire ? fire_left : hold_left;
      act_side_q  <= burst_fire ? fire_side : hold_side;
      act_mask_q  <= (act_load ? pend_mask_q : act_mask_q) & ~mz_dma_hz_close_i;
      act_beats_q <= burst_fire ? fire_beats : hold_beats;
      act_last_q  <= burst_fire ? fire_last : hold_last;
    end
  end

  assign mz_dma_req_ready_o   = !pend_valid_q;
  assign mz_dma_burst_valid_o = act_valid_q && !held;
  assign mz_dma_burst_addr_o  = {act_addr_q, 6'd0};
  assign mz_dma_burst_beats_o = act_beats_q;
  assign mz_dma_burst_last_o  = act_last_q;
  assign mz_dma_burst_side_o  = act_side_q;
  assign mz_dma_split_idle_o  = !pend_valid_q && !act_valid_q;

  wire unused = |mz_dma_req_addr_i[5:0];  // requests are beat aligned

endmodule
