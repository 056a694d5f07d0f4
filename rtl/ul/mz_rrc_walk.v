// k-order walk of the circular buffer with lap accumulation, 64 positions per cycle.
module mz_rrc_walk #(
    parameter HARQ_W = 8,
    parameter META_W = 16,
    parameter CREDITS = 8  // chunk FIFO entries
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // BLOCK
    input  wire                   mz_rrc_walk_start_i,
    input  wire [           15:0] mz_rrc_walk_e_i,
    input  wire [           15:0] mz_rrc_walk_k0_i,
    input  wire [           15:0] mz_rrc_walk_ncb_i,
    input  wire [           15:0] mz_rrc_walk_kp_i,
    input  wire [           15:0] mz_rrc_walk_k_i,
    input  wire [            8:0] mz_rrc_walk_zc_i,
    input  wire                   mz_rrc_walk_bg_i,
    input  wire [     META_W-1:0] mz_rrc_walk_meta_i,
    output wire                   mz_rrc_walk_done_o,       // with the last read issue
    output wire                   mz_rrc_walk_idle_o,
    // RECEIVE BUFFER READ
    output wire                   mz_rrc_walk_rd_en_o,
    output wire [           14:0] mz_rrc_walk_rd_start_o,
    input  wire [          511:0] mz_rrc_walk_rd_data_i,    // the cycle after the read
    // CHUNKS
    output wire                   mz_rrc_walk_chk_valid_o,
    output wire [64*HARQ_W-1:0]   mz_rrc_walk_chk_new_o,
    output wire [           63:0] mz_rrc_walk_chk_cov_o,
    output wire [           63:0] mz_rrc_walk_chk_fill_o,
    output wire [           63:0] mz_rrc_walk_chk_zero_o,
    output wire [            9:0] mz_rrc_walk_chk_index_o,
    output wire                   mz_rrc_walk_chk_first_o,
    output wire                   mz_rrc_walk_chk_last_o,
    output wire                   mz_rrc_walk_chk_stride_o,  // inside the HARQ stride
    output wire                   mz_rrc_walk_chk_stride_last_o,
    output wire [     META_W-1:0] mz_rrc_walk_chk_meta_o,
    input  wire                   mz_rrc_walk_chk_pop_i
);

  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_FILL = 2'd1;
  localparam [1:0] KIND_ZERO = 2'd2;
  localparam signed [9:0] HARQ_MAX = (1 << (HARQ_W - 1)) - 1;
  localparam CREDIT_W = $clog2(CREDITS + 1);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP1 = 3'd1;
  localparam [2:0] ST_SETUP2 = 3'd2;
  localparam [2:0] ST_SETUP3 = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;

  // BLOCK CONSTANTS
  reg [2:0] state_q;
  reg gen_active_q;
  integer slot;
  reg [15:0] e_q;
  reg [15:0] k0_q;
  reg [15:0] ncb_q;
  reg [15:0] kp_q;
  reg [15:0] k_q;
  reg [8:0] zc_q;
  reg bg_q;
  reg [META_W-1:0] meta_q;
  reg [15:0] fstart_q;  // first filler position
  reg [15:0] fend_q;  // one past the last filler position
  reg [15:0] filler_q;
  reg [15:0] nonfill_q;  // Ncb minus filler
  reg [15:0] span_q;  // N, codeword bits after the punctured columns
  reg [15:0] base_q;  // non-filler positions below k0
  reg [9:0] stride_chunks_q;
  reg [9:0] last_chunk_q;
  reg [15:0] bound_q[0:3];  // k0, filler edges and Ncb in increasing order
  reg signed [17:0] e_minus_nf_q;

  wire [9:0] two_zc = {zc_q, 1'b0};
  wire [15:0] zc_word = {7'd0, zc_q};

  // Filler below 2Zc lies in the punctured columns, outside the circular buffer, so the range
  // starts at 0 when K' < 2Zc.
  wire [15:0] fill_start = (kp_q > {6'd0, two_zc}) ? kp_q - {6'd0, two_zc} : 16'd0;
  wire [15:0] fill_end = k_q - {6'd0, two_zc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE:   state_q <= mz_rrc_walk_start_i ? ST_SETUP1 : ST_IDLE;
        ST_SETUP1: state_q <= ST_SETUP2;
        ST_SETUP2: state_q <= ST_SETUP3;
        ST_SETUP3: state_q <= ST_RUN;
        default:   state_q <= gen_active_q ? ST_RUN : ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (mz_rrc_walk_start_i && (state_q == ST_IDLE)) begin
      e_q    <= mz_rrc_walk_e_i;
      k0_q   <= mz_rrc_walk_k0_i;
      ncb_q  <= mz_rrc_walk_ncb_i;
      kp_q   <= mz_rrc_walk_kp_i;
      k_q    <= mz_rrc_walk_k_i;
      zc_q   <= mz_rrc_walk_zc_i;
      bg_q   <= mz_rrc_walk_bg_i;
      meta_q <= mz_rrc_walk_meta_i;
    end
    if (state_q == ST_SETUP1) begin
      fstart_q  <= fill_start;
      fend_q    <= fill_end;
      filler_q  <= fill_end - fill_start;
      nonfill_q <= ncb_q - (fill_end - fill_start);
      span_q    <= bg_q ? ((zc_word << 5) + (zc_word << 4) + (zc_word << 1)) :
          ((zc_word << 6) + (zc_word << 1));
    end
    if (state_q == ST_SETUP2) begin
      base_q <= (k0_q <= fstart_q) ? k0_q : (k0_q >= fend_q) ? k0_q - filler_q : fstart_q;
      last_chunk_q <= span_q[15:6] + {9'd0, |span_q[5:0]} - 10'd1;
      stride_chunks_q <= ncb_q[15:6] + {9'd0, |ncb_q[5:0]};
      e_minus_nf_q <= $signed({2'b00, e_q}) - $signed({2'b00, nonfill_q});
    end
  end

  // BOUNDARY ORDER
  // Each boundary's place is the count of boundaries below it, ties going to the lower index.
  wire [15:0] bound_raw[0:3];
  wire [15:0] sorted[0:3];
  wire [ 1:0] place[0:3];

  assign bound_raw[0] = k0_q;
  assign bound_raw[1] = fstart_q;
  assign bound_raw[2] = fend_q;
  assign bound_raw[3] = ncb_q;

  genvar item;
  genvar other;
  generate
    for (item = 0; item < 4; item = item + 1) begin : g_place
      wire [3:0] below;
      for (other = 0; other < 4; other = other + 1) begin : g_other
        if (other < item) begin : g_lower
          assign below[other] = (bound_raw[other] <= bound_raw[item]);
        end else if (other > item) begin : g_upper
          assign below[other] = (bound_raw[other] < bound_raw[item]);
        end else begin : g_self
          assign below[other] = 1'b0;
        end
      end
      assign place[item] = {1'b0, below[0]} + {1'b0, below[1]} + {1'b0, below[2]} +
          {1'b0, below[3]};
    end
    for (item = 0; item < 4; item = item + 1) begin : g_sorted
      assign sorted[item] = ({16{place[0] == item}} & bound_raw[0]) |
          ({16{place[1] == item}} & bound_raw[1]) | ({16{place[2] == item}} & bound_raw[2]) |
          ({16{place[3] == item}} & bound_raw[3]);
    end
  endgenerate

  always @(posedge clk) begin
    if (state_q == ST_SETUP3) begin
      for (slot = 0; slot < 4; slot = slot + 1) begin
        bound_q[slot] <= sorted[slot];
      end
    end
  end

  // SEGMENT GENERATOR
  // A segment is a run of positions inside one chunk with one kind and consecutive ranks. It ends
  // at the chunk end or at the next of k0, the filler edges and Ncb, the first sorted boundary
  // above the current position.
  reg  [15:0] gen_pos_q;
  wire [15:0] chunk_end = {gen_pos_q[15:6] + 10'd1, 6'd0};
  wire [ 3:0] above;

  generate
    for (item = 0; item < 4; item = item + 1) begin : g_above
      assign above[item] = (bound_q[item] > gen_pos_q);
    end
  endgenerate

  wire [15:0] next_bound = above[0] ? bound_q[0] : above[1] ? bound_q[1] :
      above[2] ? bound_q[2] : bound_q[3];
  wire        bound_first = (|above) && (next_bound < chunk_end);
  wire [15:0] seg_end = bound_first ? next_bound : chunk_end;
  wire [1:0] gen_kind = (gen_pos_q >= ncb_q) ? KIND_ZERO :
      ((gen_pos_q >= fstart_q) && (gen_pos_q < fend_q)) ? KIND_FILL : KIND_DATA;
  wire gen_last = (gen_pos_q[15:6] == last_chunk_q) && !bound_first;

  reg         seg_valid_q;
  reg  [15:0] seg_pos_q;
  reg  [15:0] seg_end_q;
  reg  [ 1:0] seg_kind_q;
  reg         seg_last_q;
  wire        rank_load;
  wire        seg_load = gen_active_q && (!seg_valid_q || rank_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_active_q <= 1'b0;
      gen_pos_q    <= 16'd0;
      seg_valid_q  <= 1'b0;
    end else begin
      if (state_q == ST_SETUP3) begin
        gen_active_q <= 1'b1;
        gen_pos_q    <= 16'd0;
      end else if (seg_load) begin
        gen_pos_q <= seg_end;
        if (gen_last) begin
          gen_active_q <= 1'b0;
        end
      end
      if (seg_load) begin
        seg_valid_q <= 1'b1;
      end else if (rank_load) begin
        seg_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (seg_load) begin
      seg_pos_q  <= gen_pos_q;
      seg_end_q  <= seg_end;
      seg_kind_q <= gen_kind;
      seg_last_q <= gen_last;
    end
  end

  // RANK
  // rank(k) counts the non-filler positions from k0 up to k, around the circular buffer.
  wire [16:0] pos_nonfill = {1'b0, seg_pos_q} - ((seg_pos_q >= fend_q) ? {1'b0, filler_q} : 17'd0);
  wire [16:0] seg_rank = pos_nonfill - {1'b0, base_q} +
      ((seg_pos_q < k0_q) ? {1'b0, nonfill_q} : 17'd0);
  wire [15:0] seg_chunk_base = {seg_pos_q[15:6], 6'd0};
  wire [15:0] seg_hi = seg_end_q - seg_chunk_base;

  reg         rank_valid_q;
  reg  [15:0] rank_q;
  reg  [ 5:0] rank_lo_q;
  reg  [ 6:0] rank_hi_q;
  reg  [ 1:0] rank_kind_q;
  reg  [ 9:0] rank_index_q;
  reg         rank_last_q;
  wire        rank_take;

  assign rank_load = seg_valid_q && (!rank_valid_q || rank_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_q <= 1'b0;
    end else if (rank_load) begin
      rank_valid_q <= 1'b1;
    end else if (rank_take) begin
      rank_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rank_load) begin
      rank_q       <= seg_rank[15:0];
      rank_lo_q    <= seg_pos_q[5:0];
      rank_hi_q    <= seg_hi[6:0];
      rank_kind_q  <= seg_kind_q;
      rank_index_q <= seg_pos_q[15:6];
      rank_last_q  <= seg_last_q;
    end
  end

  // LAPS
  // A data segment is read once per lap, t = rank + lap Nf, while t < E.
  reg                 lap_first_q;
  reg  [        15:0] lap_t_q;
  reg  [CREDIT_W-1:0] inflight_q;

  wire [        15:0] t_now = lap_first_q ? rank_q : lap_t_q;
  wire                is_data = (rank_kind_q == KIND_DATA);
  wire                more_laps = is_data && ($signed({2'b00, t_now}) < e_minus_nf_q);
  wire                chunk_open = (rank_lo_q == 6'd0) && lap_first_q;
  wire                credit_ok = (inflight_q < CREDITS[CREDIT_W-1:0]);
  wire                lap_fire = rank_valid_q && (!chunk_open || credit_ok);
  wire                chunk_close = (rank_hi_q == 7'd64) && !more_laps;
  wire [        16:0] left_in_e = {1'b0, e_q} - {1'b0, t_now};
  wire [         6:0] cover_len = (t_now >= e_q) ? 7'd0 :
      (left_in_e >= 17'd64) ? 7'd64 : left_in_e[6:0];

  assign rank_take = lap_fire && !more_laps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lap_first_q <= 1'b1;
      lap_t_q     <= 16'd0;
      inflight_q  <= {CREDIT_W{1'b0}};
    end else begin
      if (lap_fire) begin
        lap_first_q <= !more_laps;
        lap_t_q     <= t_now + nonfill_q;
      end
      inflight_q <= inflight_q + {{(CREDIT_W - 1) {1'b0}}, lap_fire && chunk_open} -
          {{(CREDIT_W - 1) {1'b0}}, mz_rrc_walk_chk_pop_i};
    end
  end

  genvar lane;

  // OP STAGE, READ ISSUE
  reg         op_valid_q;
  reg         op_read_q;
  reg  [14:0] op_t_q;
  reg  [ 5:0] op_shift_q;
  reg  [ 5:0] op_lo_q;
  reg  [ 6:0] op_hi_q;
  reg  [ 6:0] op_cover_q;  // lanes from lo on that this lap covers
  reg  [ 1:0] op_kind_q;
  reg         op_open_q;
  reg         op_close_q;
  reg         op_last_q;
  reg  [ 9:0] op_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_read_q  <= 1'b0;
    end else begin
      op_valid_q <= lap_fire;
      op_read_q  <= lap_fire && is_data;
    end
  end

  always @(posedge clk) begin
    if (lap_fire) begin
      op_t_q     <= t_now[14:0];
      op_shift_q <= t_now[5:0] - rank_lo_q;
      op_lo_q    <= rank_lo_q;
      op_hi_q    <= rank_hi_q;
      op_cover_q <= cover_len;
      op_kind_q  <= rank_kind_q;
      op_open_q  <= chunk_open;
      op_close_q <= chunk_close;
      op_last_q  <= rank_last_q && !more_laps;
      op_index_q <= rank_index_q;
    end
  end

  assign mz_rrc_walk_rd_en_o = op_read_q;
  assign mz_rrc_walk_rd_start_o = op_t_q;
  assign mz_rrc_walk_done_o = lap_fire && rank_last_q && !more_laps;

  // Lane masks of the op
  wire [ 7:0] cover_end = {2'b00, op_lo_q} + {1'b0, op_cover_q};
  wire [ 7:0] data_hi = (cover_end < {1'b0, op_hi_q}) ? cover_end : {1'b0, op_hi_q};
  wire [63:0] below_lo = ~({64{1'b1}} << op_lo_q);
  wire [63:0] below_hi = ~({64{1'b1}} << op_hi_q);
  wire [63:0] below_data = ~({64{1'b1}} << data_hi);
  wire [63:0] seg_mask = below_hi & ~below_lo;
  wire [63:0] op_sel = (op_kind_q == KIND_DATA) ? (below_data & ~below_lo) : 64'd0;
  wire [63:0] op_fill = (op_kind_q == KIND_FILL) ? seg_mask : 64'd0;
  wire [63:0] op_zero = (op_kind_q == KIND_ZERO) ? seg_mask : 64'd0;

  // READ DATA, ROTATION TO K LANES
  // Lane y of the read holds t + ((y - t) mod 64), which belongs at k lane y - (t - lo).
  reg         m1_valid_q;
  reg  [ 5:0] m1_shift_q;
  reg  [63:0] m1_sel_q;
  reg  [63:0] m1_fill_q;
  reg  [63:0] m1_zero_q;
  reg         m1_open_q;
  reg         m1_close_q;
  reg         m1_last_q;
  reg  [ 9:0] m1_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= op_valid_q;
    end
  end

  always @(posedge clk) begin
    if (op_valid_q) begin
      m1_shift_q <= op_shift_q;
      m1_sel_q   <= op_sel;
      m1_fill_q  <= op_fill;
      m1_zero_q  <= op_zero;
      m1_open_q  <= op_open_q;
      m1_close_q <= op_close_q;
      m1_last_q  <= op_last_q;
      m1_index_q <= op_index_q;
    end
  end

  wire [511:0] rot_lo;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (0)
  ) u_rot_lo (
      .mz_rrc_rot_data_i  (mz_rrc_walk_rd_data_i),
      .mz_rrc_rot_amount_i(m1_shift_q),
      .mz_rrc_rot_data_o  (rot_lo)
  );

  reg          m2_valid_q;
  reg  [  5:0] m2_shift_q;
  reg  [ 63:0] m2_sel_q;
  reg  [ 63:0] m2_fill_q;
  reg  [ 63:0] m2_zero_q;
  reg          m2_open_q;
  reg          m2_close_q;
  reg          m2_last_q;
  reg  [  9:0] m2_index_q;
  reg  [511:0] m2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (m1_valid_q) begin
      m2_shift_q <= m1_shift_q;
      m2_sel_q   <= m1_sel_q;
      m2_fill_q  <= m1_fill_q;
      m2_zero_q  <= m1_zero_q;
      m2_open_q  <= m1_open_q;
      m2_close_q <= m1_close_q;
      m2_last_q  <= m1_last_q;
      m2_index_q <= m1_index_q;
      m2_data_q  <= rot_lo;
    end
  end

  wire [511:0] rot_hi;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (0)
  ) u_rot_hi (
      .mz_rrc_rot_data_i  (m2_data_q),
      .mz_rrc_rot_amount_i(m2_shift_q),
      .mz_rrc_rot_data_o  (rot_hi)
  );

  reg          m3_valid_q;
  reg  [ 63:0] m3_sel_q;
  reg  [ 63:0] m3_fill_q;
  reg  [ 63:0] m3_zero_q;
  reg          m3_open_q;
  reg          m3_close_q;
  reg          m3_last_q;
  reg  [  9:0] m3_index_q;
  reg  [511:0] m3_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_valid_q <= 1'b0;
    end else begin
      m3_valid_q <= m2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (m2_valid_q) begin
      m3_sel_q   <= m2_sel_q;
      m3_fill_q  <= m2_fill_q;
      m3_zero_q  <= m2_zero_q;
      m3_open_q  <= m2_open_q;
      m3_close_q <= m2_close_q;
      m3_last_q  <= m2_last_q;
      m3_index_q <= m2_index_q;
      m3_data_q  <= rot_hi;
    end
  end

  // LAP ACCUMULATION
  // Laps arrive in increasing t, so each add saturates in increasing e as the rule asks.
  wire [64*(10-HARQ_W)-1:0] sum_unused;
  reg [64*HARQ_W-1:0] acc_q;
  reg [         63:0] cov_q;
  reg [         63:0] fill_q;
  reg [         63:0] zero_q;
  wire [64*HARQ_W-1:0] acc_d;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_acc
      wire signed [HARQ_W-1:0] prior = m3_open_q ? {HARQ_W{1'b0}} : acc_q[lane*HARQ_W+:HARQ_W];
      wire signed [       7:0] llr = m3_data_q[lane*8+:8];
      wire signed [       9:0] sum = {{(10 - HARQ_W) {prior[HARQ_W-1]}}, prior} +
          {{2{llr[7]}}, llr};
      wire signed [       9:0] sum_sat = (sum > HARQ_MAX) ? HARQ_MAX :
          (sum < -HARQ_MAX) ? -HARQ_MAX : sum;
      assign acc_d[lane*HARQ_W+:HARQ_W] = m3_sel_q[lane] ? sum_sat[HARQ_W-1:0] : prior;
      assign sum_unused[lane*(10-HARQ_W)+:10-HARQ_W] = sum_sat[9:HARQ_W];
    end
  endgenerate

  reg       push_valid_q;
  reg [9:0] push_index_q;
  reg       push_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= m3_valid_q && m3_close_q;
    end
  end

  always @(posedge clk) begin
    if (m3_valid_q) begin
      acc_q  <= acc_d;
      cov_q  <= (m3_open_q ? 64'd0 : cov_q) | m3_sel_q;
      fill_q <= (m3_open_q ? 64'd0 : fill_q) | m3_fill_q;
      zero_q <= (m3_open_q ? 64'd0 : zero_q) | m3_zero_q;
    end
    if (m3_valid_q && m3_close_q) begin
      push_index_q <= m3_index_q;
      push_last_q  <= m3_last_q;
    end
  end

  assign mz_rrc_walk_chk_valid_o = push_valid_q;
  assign mz_rrc_walk_chk_new_o = acc_q;
  assign mz_rrc_walk_chk_cov_o = cov_q;
  assign mz_rrc_walk_chk_fill_o = fill_q;
  assign mz_rrc_walk_chk_zero_o = zero_q;
  assign mz_rrc_walk_chk_index_o = push_index_q;
  assign mz_rrc_walk_chk_first_o = (push_index_q == 10'd0);
  assign mz_rrc_walk_chk_last_o = push_last_q;
  assign mz_rrc_walk_chk_stride_o = (push_index_q < stride_chunks_q);
  assign mz_rrc_walk_chk_stride_last_o = (push_index_q == stride_chunks_q - 10'd1);
  assign mz_rrc_walk_chk_meta_o = meta_q;
  wire unused = seg_rank[16] | (|seg_hi[15:7]) | (|sum_unused);

  assign mz_rrc_walk_idle_o = (state_q == ST_IDLE) && !seg_valid_q && !rank_valid_q &&
      !op_valid_q && !m1_valid_q && !m2_valid_q && !m3_valid_q && !push_valid_q;

endmodule
