// Selection walk of soft-readout chunks into runs of e-indices, one run per cycle.
module mz_sor_walk (
    input  wire         clk,
    input  wire         rst_n,
    // BLOCK
    input  wire         mz_sor_walk_start_i,
    input  wire [ 15:0] mz_sor_walk_e_i,
    input  wire [ 15:0] mz_sor_walk_k0_i,
    input  wire [ 15:0] mz_sor_walk_ncb_i,
    input  wire [ 15:0] mz_sor_walk_kp_i,
    input  wire [ 15:0] mz_sor_walk_k_i,
    input  wire [  8:0] mz_sor_walk_zc_i,
    output wire         mz_sor_walk_done_o,    // with the last buffer write
    output wire         mz_sor_walk_idle_o,
    // CHUNKS OF THE WALKED ENGINE
    input  wire         mz_sor_walk_so_valid_i,
    output wire         mz_sor_walk_so_ready_o,
    input  wire [511:0] mz_sor_walk_so_data_i,
    input  wire [ 15:0] mz_sor_walk_so_k_i,
    input  wire [  6:0] mz_sor_walk_so_count_i,
    input  wire         mz_sor_walk_so_last_i,
    // TRANSMIT BUFFER WRITE
    output wire         mz_sor_walk_wr_en_o,
    output wire [ 14:0] mz_sor_walk_wr_start_o,  // e-index of the run start
    output wire [ 63:0] mz_sor_walk_wr_mask_o,   // RAM lanes written
    output wire [511:0] mz_sor_walk_wr_data_o    // run rotated onto RAM lanes
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP1 = 2'd1;
  localparam [1:0] ST_SETUP2 = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  // BLOCK CONSTANTS
  reg [1:0] state_q;
  reg last_taken_q;
  reg [15:0] e_q;
  reg [15:0] k0_q;
  reg [15:0] ncb_q;
  reg [15:0] kp_q;
  reg [15:0] k_q;
  reg [8:0] zc_q;
  reg [15:0] fstart_q;  // first filler position, clipped to Ncb
  reg [15:0] fend_q;  // one past the last filler position, clipped to Ncb
  reg [15:0] filler_q;
  reg [15:0] nonfill_q;  // L_nf
  reg signed [17:0] e_minus_nf_q;
  reg [15:0] off_q[0:3];  // rank minus k, by {k >= fend, k < k0}

  wire [15:0] two_zc = {6'd0, zc_q, 1'b0};
  wire [15:0] fill_start = (kp_q > two_zc) ? kp_q - two_zc : 16'd0;
  wire [15:0] fill_end = k_q - two_zc;
  wire walk_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE:   state_q <= mz_sor_walk_start_i ? ST_SETUP1 : ST_IDLE;
        ST_SETUP1: state_q <= ST_SETUP2;
        ST_SETUP2: state_q <= ST_RUN;
        default:   state_q <= walk_done ? ST_IDLE : ST_RUN;
      endcase
    end
  end

  always @(posedge clk) begin
    if (mz_sor_walk_start_i && (state_q == ST_IDLE)) begin
      e_q   <= mz_sor_walk_e_i;
      k0_q  <= mz_sor_walk_k0_i;
      ncb_q <= mz_sor_walk_ncb_i;
      kp_q  <= mz_sor_walk_kp_i;
      k_q   <= mz_sor_walk_k_i;
      zc_q  <= mz_sor_walk_zc_i;
    end
    if (state_q == ST_SETUP1) begin
      fstart_q <= (fill_start < ncb_q) ? fill_start : ncb_q;
      fend_q   <= (fill_end < ncb_q) ? fill_end : ncb_q;
    end
  end

  wire [15:0] filler = fend_q - fstart_q;
  wire [15:0] base = (k0_q <= fstart_q) ? k0_q : (k0_q >= fend_q) ? k0_q - filler : fstart_q;
  wire [15:0] nonfill = ncb_q - filler;

  always @(posedge clk) begin
    if (state_q == ST_SETUP2) begin
      filler_q     <= filler;
      nonfill_q    <= nonfill;
      e_minus_nf_q <= $signed({2'b00, e_q}) - $signed({2'b00, nonfill});
      off_q[0]     <= 16'd0 - base;
      off_q[1]     <= nonfill - base;
      off_q[2]     <= 16'd0 - filler - base;
      off_q[3]     <= nonfill - filler - base;
    end
  end

  // CHUNK STAGE
  reg         c0_valid_q;
  reg [511:0] c0_data_q;
  reg [ 15:0] c0_k_q;
  reg [  6:0] c0_count_q;
  reg         c0_last_q;
  wire        b1_free;
  wire        c0_move = c0_valid_q && b1_free;
  wire        chunk_fire = mz_sor_walk_so_valid_i && mz_sor_walk_so_ready_o;

  assign mz_sor_walk_so_ready_o = (state_q == ST_RUN) && !last_taken_q && (!c0_valid_q || c0_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q   <= 1'b0;
      last_taken_q <= 1'b0;
    end else begin
      if (chunk_fire) begin
        c0_valid_q <= 1'b1;
      end else if (c0_move) begin
        c0_valid_q <= 1'b0;
      end
      if (chunk_fire && mz_sor_walk_so_last_i) begin
        last_taken_q <= 1'b1;
      end else if (walk_done) begin
        last_taken_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (chunk_fire) begin
      c0_data_q  <= mz_sor_walk_so_data_i;
      c0_k_q     <= mz_sor_walk_so_k_i;
      c0_count_q <= mz_sor_walk_so_count_i;
      c0_last_q  <= mz_sor_walk_so_last_i;
    end
  end

  // DATA LENGTH AND FILL LEVEL
  // Chunks never cross k0 or the filler end, so the data part of a chunk is a prefix ending at the
  // filler start or at the chunk end. A run starts afresh at k0 and after the filler, and ends
  // with a chunk that reaches the filler or ends the block. The fill level of the run that the
  // gather stage will hold when this chunk gets there follows from these alone.
  wire [15:0] to_filler = fstart_q - c0_k_q;
  wire        below_fill = (c0_k_q < fstart_q);
  wire        above_fill = (c0_k_q >= fend_q);
  wire [ 6:0] c0_len = below_fill ? ((to_filler < {9'd0, c0_count_q}) ? to_filler[6:0] :
      c0_count_q) : above_fill ? c0_count_q : 7'd0;
  wire        c0_break = (c0_k_q == k0_q) || ((c0_k_q == fend_q) && (filler_q != 16'd0));
  wire        c0_close = (c0_len != c0_count_q) || c0_last_q;

  // RANK
  // rank(k) counts the non-filler positions from k0 up to k, around the circular buffer. A run
  // never crosses k0 or the filler, so its ranks follow on from its first chunk's.
  wire [15:0] c0_rank = c0_k_q + off_q[{above_fill, c0_k_q < k0_q}];
  reg  [ 5:0] fill_q;
  wire [ 5:0] c0_fill = c0_break ? 6'd0 : fill_q;
  wire [ 5:0] c0_next_fill = c0_fill + c0_len[5:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 6'd0;
    end else if (state_q == ST_SETUP1) begin
      fill_q <= 6'd0;
    end else if (c0_move) begin
      fill_q <= c0_close ? 6'd0 : c0_next_fill;
    end
  end

  // ROTATION TO THE FILL LEVEL
  // Byte j of the chunk goes to lane (fill + j) mod 64.
  reg          b1_valid_q;
  reg  [511:0] b1_data_q;
  reg  [ 15:0] b1_rank_q;
  reg  [  6:0] b1_len_q;
  reg  [  5:0] b1_fill_q;
  reg          b1_break_q;
  reg          b1_close_q;
  reg          b1_last_q;
  wire         b2_free;
  wire         b1_move = b1_valid_q && b2_free;

  assign b1_free = !b1_valid_q || b1_move;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else if (c0_move) begin
      b1_valid_q <= 1'b1;
    end else if (b1_move) begin
      b1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (c0_move) begin
      b1_data_q  <= c0_data_q;
      b1_rank_q  <= c0_rank;
      b1_len_q   <= c0_len;
      b1_fill_q  <= c0_fill;
      b1_break_q <= c0_break;
      b1_close_q <= c0_close;
      b1_last_q  <= c0_last_q;
    end
  end

  wire [511:0] b1_data_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (1)
  ) u_rot_fill_lo (
      .mz_rrc_rot_data_i  (b1_data_q),
      .mz_rrc_rot_amount_i(b1_fill_q),
      .mz_rrc_rot_data_o  (b1_data_rot)
  );

  reg          b2_valid_q;
  reg  [511:0] b2_data_q;
  reg  [ 15:0] b2_rank_q;
  reg  [  6:0] b2_len_q;
  reg  [  5:0] b2_fill_q;
  reg          b2_break_q;
  reg          b2_close_q;
  reg          b2_last_q;
  wire         b2_take;

  assign b2_free = !b2_valid_q || b2_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_valid_q <= 1'b0;
    end else if (b1_move) begin
      b2_valid_q <= 1'b1;
    end else if (b2_take) begin
      b2_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b1_move) begin
      b2_data_q  <= b1_data_rot;
      b2_rank_q  <= b1_rank_q;
      b2_len_q   <= b1_len_q;
      b2_fill_q  <= b1_fill_q;
      b2_break_q <= b1_break_q;
      b2_close_q <= b1_close_q;
      b2_last_q  <= b1_last_q;
    end
  end

  wire [511:0] b2_data_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (1)
  ) u_rot_fill_hi (
      .mz_rrc_rot_data_i  (b2_data_q),
      .mz_rrc_rot_amount_i(b2_fill_q),
      .mz_rrc_rot_data_o  (b2_data_rot)
  );

  // GATHER
  // The run being gathered holds lanes below its length. A full run goes to the lap stage with the
  // chunk that fills it, and the rest of that chunk stays. At a break the gathered run goes out
  // alone first, and after a closing chunk that overflowed, the rest goes out in a cycle of its own.
  reg  [511:0] run_data_q;
  reg  [  5:0] run_len_q;
  reg  [ 15:0] run_rank_q;
  reg          flush_q;
  reg          flush_last_q;
  wire         c1_free;
  wire [  6:0] gather_total = {1'b0, run_len_q} + b2_len_q;
  wire [ 15:0] gather_rank = (run_len_q == 6'd0) ? b2_rank_q : run_rank_q;
  wire         gather_alone = flush_q || (b2_valid_q && b2_break_q && (run_len_q != 6'd0));
  wire         gather_full = (gather_total >= 7'd64);
  wire [511:0] merged;
  wire [ 63:0] below_run = ~({64{1'b1}} << run_len_q);

  genvar lane;
  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_merge
      assign merged[lane*8+:8] = below_run[lane] ? run_data_q[lane*8+:8] : b2_data_rot[lane*8+:8];
    end
  endgenerate

  assign b2_take = b2_valid_q && c1_free && !gather_alone;

  // A closing chunk with nothing gathered, inside the filler, sends nothing unless it ends the block.
  wire        emit = c1_free && (gather_alone || (b2_take && (gather_full ||
      (b2_close_q && ((gather_total != 7'd0) || b2_last_q)))));
  wire [15:0] emit_rank = gather_alone ? run_rank_q : gather_rank;
  wire [ 6:0] emit_len = gather_alone ? {1'b0, run_len_q} : gather_full ? 7'd64 : gather_total;
  wire        emit_last = flush_q ? flush_last_q :
      (!gather_alone && b2_last_q && !(gather_full && (gather_total != 7'd64)));
  wire [511:0] emit_data = gather_alone ? run_data_q : merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len_q    <= 6'd0;
      flush_q      <= 1'b0;
      flush_last_q <= 1'b0;
    end else if (c1_free) begin
      if (gather_alone) begin
        run_len_q <= 6'd0;
        flush_q   <= 1'b0;
      end else if (b2_take) begin
        if (gather_full) begin
          run_len_q    <= gather_total[5:0];
          flush_q      <= b2_close_q && (gather_total != 7'd64);
          flush_last_q <= b2_last_q;
        end else begin
          run_len_q <= b2_close_q ? 6'd0 : gather_total[5:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (c1_free && !gather_alone && b2_take) begin
      if (gather_full) begin
        run_data_q <= b2_data_rot;
        run_rank_q <= gather_rank + 16'd64;
      end else begin
        run_data_q <= merged;
        run_rank_q <= gather_rank;
      end
    end
  end


  // LAP STAGE
  // One run per lap, t = rank + lap L_nf, while t < E. The run stays here until its last lap.
  reg         c1_valid_q;
  reg [511:0] c1_data_q;
  reg [ 15:0] c1_t_q;
  reg [  6:0] c1_len_q;
  reg         c1_last_q;

  wire [16:0] left_in_e = {1'b0, e_q} - {1'b0, c1_t_q};
  wire        c1_write = c1_valid_q && (c1_len_q != 7'd0) && (c1_t_q < e_q);
  wire [ 6:0] c1_run = (left_in_e < {10'd0, c1_len_q}) ? left_in_e[6:0] : c1_len_q;
  wire        c1_more = (c1_len_q != 7'd0) && ($signed({2'b00, c1_t_q}) < e_minus_nf_q);
  wire        c1_take = c1_valid_q && !c1_more;

  assign c1_free = !c1_valid_q || c1_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else if (emit) begin
      c1_valid_q <= 1'b1;
    end else if (c1_take) begin
      c1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      c1_data_q <= emit_data;
      c1_t_q    <= emit_rank;
      c1_len_q  <= emit_len;
      c1_last_q <= emit_last;
    end else if (c1_valid_q && c1_more) begin
      c1_t_q <= c1_t_q + nonfill_q;
    end
  end

  // RUN MASK
  wire [63:0] run_mask;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_mask
      assign run_mask[lane] = (lane < c1_run);
    end
  endgenerate

  // ROTATION ONTO RAM LANES
  // Lane j of a run goes to RAM lane (t + j) mod 64.
  wire rot_busy;

  mz_run_rot u_rot (
      .clk               (clk),
      .rst_n             (rst_n),
      .mz_run_rot_valid_i(c1_write),
      .mz_run_rot_done_i (c1_take && c1_last_q),
      .mz_run_rot_start_i(c1_t_q[14:0]),
      .mz_run_rot_mask_i (run_mask),
      .mz_run_rot_data_i (c1_data_q),
      .mz_run_rot_valid_o(mz_sor_walk_wr_en_o),
      .mz_run_rot_done_o (walk_done),
      .mz_run_rot_start_o(mz_sor_walk_wr_start_o),
      .mz_run_rot_mask_o (mz_sor_walk_wr_mask_o),
      .mz_run_rot_data_o (mz_sor_walk_wr_data_o),
      .mz_run_rot_busy_o (rot_busy)
  );

  assign mz_sor_walk_done_o = walk_done;
  assign mz_sor_walk_idle_o = (state_q == ST_IDLE);

  wire unused = |{left_in_e[16:7], rot_busy};

endmodule
