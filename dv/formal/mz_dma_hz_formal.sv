// Formal harness of the HARQ hazard hold: mz_dma_hz with a read splitter that checks it.
module mz_dma_hz_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        hz_valid,
    input wire [63:0] hz_addr,
    input wire [15:0] hz_bytes,
    input wire [15:0] hz_tag,
    input wire        close_valid,
    input wire [15:0] close_tag,
    input wire        req_valid,
    input wire [63:0] req_addr,
    input wire [15:0] req_beats,
    input wire        req_first,
    input wire [15:0] req_area,
    input wire        burst_take,
    input wire        pick
);

  localparam ENTRIES = 2;
  localparam BEAT_W = 58;

  wire                      hz_ready;
  wire [       ENTRIES-1:0] hz_open;
  wire [ENTRIES*BEAT_W-1:0] hz_base;
  wire [ENTRIES*BEAT_W-1:0] hz_end;
  wire [       ENTRIES-1:0] hz_close;
  wire                      hz_idle;
  wire                      req_ready;
  wire                      burst_valid;
  wire [              63:0] burst_addr;
  wire [               6:0] burst_beats;
  wire                      burst_last;
  wire                      burst_side;
  wire                      split_idle;

  mz_dma_hz #(
      .ENTRIES(ENTRIES),
      .BEAT_W (BEAT_W)
  ) u_hz (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_dma_hz_valid_i      (hz_valid),
      .mz_dma_hz_ready_o      (hz_ready),
      .mz_dma_hz_addr_i       (hz_addr),
      .mz_dma_hz_bytes_i      (hz_bytes),
      .mz_dma_hz_tag_i        (hz_tag),
      .mz_dma_hz_close_valid_i(close_valid),
      .mz_dma_hz_close_tag_i  (close_tag),
      .mz_dma_hz_open_o       (hz_open),
      .mz_dma_hz_base_o       (hz_base),
      .mz_dma_hz_end_o        (hz_end),
      .mz_dma_hz_close_o      (hz_close),
      .mz_dma_hz_idle_o       (hz_idle)
  );

  mz_dma_split #(
      .SIDE_W(1),
      .HZ_EN (1),
      .HZ_N  (ENTRIES),
      .BEAT_W(BEAT_W)
  ) u_split (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mz_dma_req_valid_i  (req_valid),
      .mz_dma_req_ready_o  (req_ready),
      .mz_dma_req_addr_i   (req_addr),
      .mz_dma_req_beats_i  (req_beats),
      .mz_dma_req_first_i  (req_first),
      .mz_dma_req_area_i   (req_area),
      .mz_dma_req_side_i   (1'b0),
      .mz_dma_hz_open_i    (hz_open),
      .mz_dma_hz_base_i    (hz_base),
      .mz_dma_hz_end_i     (hz_end),
      .mz_dma_hz_close_i   (hz_close),
      .mz_dma_burst_valid_o(burst_valid),
      .mz_dma_burst_take_i (burst_take),
      .mz_dma_burst_addr_o (burst_addr),
      .mz_dma_burst_beats_o(burst_beats),
      .mz_dma_burst_last_o (burst_last),
      .mz_dma_burst_side_o (burst_side),
      .mz_dma_split_idle_o (split_idle)
  );

  wire hz_fire = hz_valid && hz_ready;
  wire req_fire = req_valid && req_ready;
  wire burst_fire = burst_valid && burst_take;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // CLIENT
  // Beat-aligned requests of one beat or more, an area that covers the first request, and addresses
  // in the lower half of the space so that no range wraps.
  always @(*) begin
    if (hz_valid) begin
      assume(hz_addr[5:0] == 6'd0 && !hz_addr[63]);
    end
    if (req_valid) begin
      assume(req_addr[5:0] == 6'd0 && !req_addr[63]);
      assume(req_beats != 16'd0);
      assume(!req_first || req_area >= req_beats);
    end
  end

  // TRACKED AREA
  // One opened area, chosen freely, is followed until a close with its tag.
  reg         area_q;
  reg         area_done_q;
  reg  [15:0] area_tag_q;
  reg  [58:0] area_first_q;
  reg  [58:0] area_last_q;
  reg         area_slot_q;  // the entry it takes, the lowest one closed
  reg  [ 1:0] area_age_q;
  wire [58:0] open_first = {1'b0, hz_addr[63:6]};
  wire [58:0] open_last = open_first + {43'd0, hz_bytes[15:6]} + {58'd0, |hz_bytes[5:0]};
  wire        area_closes = area_q && close_valid && (close_tag == area_tag_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      area_q       <= 1'b0;
      area_done_q  <= 1'b0;
      area_tag_q   <= 16'd0;
      area_first_q <= 59'd0;
      area_last_q  <= 59'd0;
      area_slot_q  <= 1'b0;
      area_age_q   <= 2'd0;
    end else if (hz_fire && pick && !area_q && !area_done_q) begin
      area_q       <= 1'b1;
      area_tag_q   <= hz_tag;
      area_first_q <= open_first;
      area_last_q  <= open_last;
      area_slot_q  <= hz_open[0];
      area_age_q   <= 2'd0;
    end else begin
      if (area_closes) begin
        area_q      <= 1'b0;
        area_done_q <= 1'b1;
      end
      if (area_age_q != 2'd3) begin
        area_age_q <= area_age_q + 1'b1;
      end
    end
  end

  // HELD REQUEST
  // A first request taken while the tracked area is open, whose block area overlaps it, must not
  // issue a burst before the area closes. Requests taken before it may still finish theirs.
  reg  [ 1:0] queued_q;  // requests taken and not finished, at most pending and active
  reg         held_q;
  reg  [ 1:0] ahead_q;
  reg  [57:0] held_addr_q;
  reg  [15:0] held_area_q;
  wire [58:0] req_first_beat = {1'b0, req_addr[63:6]};
  wire [58:0] req_last_beat = req_first_beat + {43'd0, req_area};
  wire        overlaps = (area_first_q < req_last_beat) && (req_first_beat < area_last_q);
  wire        request_done = burst_fire && burst_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 2'd0;
      held_q   <= 1'b0;
      ahead_q  <= 2'd0;
      held_addr_q <= 58'd0;
      held_area_q <= 16'd0;
    end else begin
      queued_q <= queued_q + req_fire - request_done;
      if (area_closes) begin
        held_q <= 1'b0;
      end else if (req_fire && req_first && area_q && overlaps) begin
        held_q      <= 1'b1;
        ahead_q     <= queued_q - request_done;
        held_addr_q <= req_addr[63:6];
        held_area_q <= req_area;
      end else if (held_q && request_done && ahead_q != 2'd0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // INTERNALS
  // Connected by the proof script to the tracker entries and the splitter's pending and active
  // stages, for the helper invariants that make the hold inductive.
  (* keep *) wire [           15:0] probe_tag0;
  (* keep *) wire [           15:0] probe_tag1;
  (* keep *) wire [           10:0] probe_beats0;
  (* keep *) wire [           10:0] probe_beats1;
  (* keep *) wire                   probe_pend_valid;
  (* keep *) wire [            1:0] probe_pend_step;
  (* keep *) wire [    ENTRIES-1:0] probe_pend_open;
  (* keep *) wire [    ENTRIES-1:0] probe_pend_mask;
  (* keep *) wire [     BEAT_W-1:0] probe_pend_addr;
  (* keep *) wire [           15:0] probe_pend_area;
  (* keep *) wire [           15:0] probe_pend_beats;
  (* keep *) wire [BEAT_W/2:0]      probe_pend_end_low;
  (* keep *) wire [     BEAT_W-1:0] probe_pend_end;
  (* keep *) wire                   probe_act_valid;
  (* keep *) wire [    ENTRIES-1:0] probe_act_mask;

  localparam HALF_W = BEAT_W / 2;
  localparam [1:0] STEP_NONE = 2'd0;
  localparam [1:0] STEP_COMPARE = 2'd1;
  localparam [1:0] STEP_END_HIGH = 2'd2;

  wire [15:0] slot_tag = area_slot_q ? probe_tag1 : probe_tag0;
  wire [10:0] slot_beats = area_slot_q ? probe_beats1 : probe_beats0;
  wire [BEAT_W-1:0] slot_base = hz_base[area_slot_q*BEAT_W+:BEAT_W];
  wire [BEAT_W-1:0] slot_end = hz_end[area_slot_q*BEAT_W+:BEAT_W];
  wire [58:0] held_end = {1'b0, held_addr_q} + {43'd0, held_area_q};
  wire [HALF_W:0] held_end_low = {1'b0, held_addr_q[HALF_W-1:0]} + {14'd0, held_area_q};
  wire        held_in_pend = held_q && area_q && (ahead_q != 2'd0 || !probe_act_valid);
  wire        held_in_act = held_q && area_q && ahead_q == 2'd0 && probe_act_valid;

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      assert(queued_q <= 2'd2);
      if (held_q && ahead_q == 2'd0) begin
        assert(!burst_fire);
      end

      // helpers
      assert(queued_q == probe_pend_valid + probe_act_valid);
      assert(!probe_pend_valid || probe_pend_beats != 16'd0);
      assert(!held_q || area_q);
      assert(!held_q || ahead_q < queued_q);
      if (area_q) begin
        assert(hz_open[area_slot_q]);
        assert(slot_tag == area_tag_q);
        assert({1'b0, slot_base} == area_first_q);
        assert({48'd0, slot_beats} == area_last_q - area_first_q);
        assert(area_last_q - area_first_q <= 59'd1024);
        if (area_age_q >= 2'd2) begin
          assert({1'b0, slot_end} == area_last_q);
        end
      end
      if (held_in_pend) begin
        assert(probe_pend_valid);
        assert(probe_pend_addr == held_addr_q);
        assert(probe_pend_area == held_area_q);
        if (probe_pend_step != STEP_NONE) begin
          assert(probe_pend_open[area_slot_q]);
          assert(area_age_q >= 2'd1);
        end else begin
          assert(probe_pend_mask[area_slot_q]);
        end
        if (probe_pend_step == STEP_END_HIGH) begin
          assert(probe_pend_end_low == held_end_low);
        end
        if (probe_pend_step == STEP_COMPARE) begin
          assert({1'b0, probe_pend_end} == held_end);
          assert(area_age_q >= 2'd2);
        end
        if (probe_pend_step == STEP_NONE || probe_pend_step == STEP_COMPARE) begin
          assert((area_first_q < held_end) && ({1'b0, held_addr_q} < area_last_q));
        end
      end
      if (held_in_act) begin
        assert(probe_act_mask[area_slot_q]);
      end
    end
  end

endmodule
