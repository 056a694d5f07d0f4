// Soft-output rate matcher: engine soft readouts back into ingress order, written over DMA.
module mz_sor #(
    parameter NUM_ENGINES = 2,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // ENGINE READOUTS
    input  wire [       NUM_ENGINES-1:0] mz_sor_so_valid_i,
    output wire [       NUM_ENGINES-1:0] mz_sor_so_ready_o,
    input  wire [   NUM_ENGINES*512-1:0] mz_sor_so_data_i,
    input  wire [    NUM_ENGINES*16-1:0] mz_sor_so_k_i,
    input  wire [     NUM_ENGINES*7-1:0] mz_sor_so_count_i,
    input  wire [       NUM_ENGINES-1:0] mz_sor_so_last_i,
    input  wire [ NUM_ENGINES*CBP_W-1:0] mz_sor_eng_prm_i,   // parameters of the block on each engine
    output reg  [       NUM_ENGINES-1:0] mz_sor_done_o,      // pulse: last soft write request of that engine's block issued
    output wire                          mz_sor_urgent_o,
    // DMA WRITE CLIENT
    output wire                          mz_sor_wrreq_valid_o,
    input  wire                          mz_sor_wrreq_ready_i,
    output wire [                  63:0] mz_sor_wrreq_addr_o,
    output wire [                  15:0] mz_sor_wrreq_beats_o,
    output wire [                   3:0] mz_sor_wrreq_id_o,
    output wire [                  15:0] mz_sor_wrreq_tag_o,
    output wire                          mz_sor_wr_valid_o,
    input  wire                          mz_sor_wr_ready_i,
    output wire [                 511:0] mz_sor_wr_data_o,
    output wire [                  63:0] mz_sor_wr_strb_o,
    input  wire                          mz_sor_wrreq_issued_i,  // pulse from the DMA: this client's request has its last burst in AW
    output wire                          mz_sor_idle_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
`include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENG_W = 2;
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_WALK = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;
  localparam [1:0] BUF_DRAIN = 2'd3;
  localparam DONE_DEPTH = 4;  // one request per engine between its take and its done

  genvar eng;
  genvar other;
  integer index;

  // ENGINE FIELDS
  wire [NUM_ENGINES-1:0] eng_q0;

  generate
    for (eng = 0; eng < NUM_ENGINES; eng = eng + 1) begin : g_fields
      assign eng_q0[eng] = (mz_sor_eng_prm_i[eng*CBP_W+MZ_P_JOB+3+:3] == 3'd0);
    end
  endgenerate

  // ARRIVAL ORDER
  // before_q[i][j] is set when engine i's readout became valid ahead of engine j's, or in the
  // same cycle with i < j. An engine that is not waiting when another arrives falls behind it, so
  // the two entries of a pair never both hold and a stale pair cannot give two winners.
  reg  [            NUM_ENGINES-1:0] held_q;  // taken by SOR, until its done
  reg  [            NUM_ENGINES-1:0] seen_q;
  // The diagonal is never read, and with one engine nothing is.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [NUM_ENGINES*NUM_ENGINES-1:0] before_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            NUM_ENGINES-1:0] waiting = mz_sor_so_valid_i & ~held_q;
  wire [            NUM_ENGINES-1:0] arrive = waiting & ~seen_q;
  wire                               any_q0 = |(waiting & eng_q0);
  wire [            NUM_ENGINES-1:0] candidate = any_q0 ? (waiting & eng_q0) : waiting;
  wire [            NUM_ENGINES-1:0] winner;

  generate
    for (eng = 0; eng < NUM_ENGINES; eng = eng + 1) begin : g_order
      wire [NUM_ENGINES-1:0] beats;
      for (other = 0; other < NUM_ENGINES; other = other + 1) begin : g_other
        if (other == eng) begin : g_self
          assign beats[other] = 1'b1;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              before_q[eng*NUM_ENGINES+other] <= 1'b0;
            end
          end
        end else begin : g_pair
          assign beats[other] = !candidate[other] || before_q[eng*NUM_ENGINES+other];
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              before_q[eng*NUM_ENGINES+other] <= 1'b0;
            end else if (arrive[eng] && arrive[other]) begin
              before_q[eng*NUM_ENGINES+other] <= (eng < other);
            end else if (arrive[eng]) begin
              before_q[eng*NUM_ENGINES+other] <= !waiting[other];
            end else if (arrive[other]) begin
              before_q[eng*NUM_ENGINES+other] <= waiting[eng];
            end
          end
        end
      end
      assign winner[eng] = candidate[eng] && (&beats);
    end
  endgenerate

  // BUFFER STATES
  reg  [1:0] buf_state_q[0:1];
  reg        walk_buf_q;
  reg        drain_buf_q;
  wire       walk_idle;
  wire       walk_done;
  wire       tps_rd_idle;
  wire       tps_rd_done;
  reg        choose_q;  // winner latched, parameters follow
  reg        walking_q;

  wire       choose = !choose_q && !walking_q && walk_idle && (buf_state_q[walk_buf_q] == BUF_FREE) &&
      (|winner);
  reg  [ENG_W-1:0] winner_index;

  always @* begin
    winner_index = {ENG_W{1'b0}};
    for (index = 0; index < NUM_ENGINES; index = index + 1) begin
      if (winner[index]) begin
        winner_index = index[ENG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= {NUM_ENGINES{1'b0}};
    end else begin
      seen_q <= (seen_q | arrive) & ~(choose ? winner : {NUM_ENGINES{1'b0}}) & mz_sor_so_valid_i;
    end
  end

  // WALKED BLOCK
  reg  [NUM_ENGINES-1:0] walk_sel_q;  // one-hot
  reg  [      ENG_W-1:0] walk_eng_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choose_q   <= 1'b0;
      walking_q  <= 1'b0;
      walk_sel_q <= {NUM_ENGINES{1'b0}};
      walk_eng_q <= {ENG_W{1'b0}};
    end else begin
      choose_q <= choose;
      if (choose) begin
        walk_sel_q <= winner;
        walk_eng_q <= winner_index;
      end
      if (choose_q) begin
        walking_q <= 1'b1;
      end else if (walk_done) begin
        walking_q <= 1'b0;
      end
    end
  end

  // FIELDS OF THE WALKED ENGINE
  reg [ 15:0] prm_e;
  reg [ 15:0] prm_k0;
  reg [ 15:0] prm_ncb;
  reg [ 15:0] prm_kp;
  reg [ 15:0] prm_k;
  reg [  8:0] prm_zc;
  reg [  3:0] prm_qm;
  reg [  5:0] prm_job;
  reg [ 63:0] prm_soft_addr;
  reg         so_valid;
  reg [511:0] so_data;
  reg [ 15:0] so_k;
  reg [  6:0] so_count;
  reg         so_last;

  always @* begin
    prm_e         = 16'd0;
    prm_k0        = 16'd0;
    prm_ncb       = 16'd0;
    prm_kp        = 16'd0;
    prm_k         = 16'd0;
    prm_zc        = 9'd0;
    prm_qm        = 4'd0;
    prm_job       = 6'd0;
    prm_soft_addr = 64'd0;
    so_valid      = 1'b0;
    so_data       = 512'd0;
    so_k          = 16'd0;
    so_count      = 7'd0;
    so_last       = 1'b0;
    for (index = 0; index < NUM_ENGINES; index = index + 1) begin
      prm_e         = prm_e | ({16{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_E+:16]);
      prm_k0        = prm_k0 | ({16{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_K0+:16]);
      prm_ncb       = prm_ncb | ({16{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_NCB+:16]);
      prm_kp        = prm_kp | ({16{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_KP+:16]);
      prm_k         = prm_k | ({16{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_K+:16]);
      prm_zc        = prm_zc | ({9{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_ZC+:9]);
      prm_qm        = prm_qm | ({4{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_QM+:4]);
      prm_job       = prm_job | ({6{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_JOB+:6]);
      prm_soft_addr = prm_soft_addr | ({64{walk_sel_q[index]}} & mz_sor_eng_prm_i[index*CBP_W+MZ_P_SOFT_ADDR+:64]);
      so_valid      = so_valid | (walk_sel_q[index] & mz_sor_so_valid_i[index]);
      so_data       = so_data | ({512{walk_sel_q[index]}} & mz_sor_so_data_i[index*512+:512]);
      so_k          = so_k | ({16{walk_sel_q[index]}} & mz_sor_so_k_i[index*16+:16]);
      so_count      = so_count | ({7{walk_sel_q[index]}} & mz_sor_so_count_i[index*7+:7]);
      so_last       = so_last | (walk_sel_q[index] & mz_sor_so_last_i[index]);
    end
  end

  // BLOCK CONTEXT PER BUFFER
  reg  [15:0] ctx_e_q     [0:1];
  reg  [15:0] ctx_row_q   [0:1];
  reg  [ 3:0] ctx_qm_q    [0:1];
  reg  [63:0] ctx_addr_q  [0:1];
  reg  [ 5:0] ctx_job_q   [0:1];
  reg  [ENG_W-1:0] ctx_eng_q[0:1];

  // E / Qm. Qm 6 divides E/2 by 3 as (x * 43691) >> 17, exact for x below 2^16. The product
  // takes the cycle after the choice, from registered E and Qm.
  reg         row_load_q;
  reg  [15:0] row_e_q;
  reg  [ 3:0] row_qm_q;
  wire [31:0] third = {17'd0, row_e_q[15:1]} * 32'd43691;
  reg  [15:0] row_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_load_q <= 1'b0;
    end else begin
      row_load_q <= choose_q;
    end
  end

  always @(posedge clk) begin
    if (choose_q) begin
      row_e_q  <= prm_e;
      row_qm_q <= prm_qm;
    end
  end

  always @* begin
    case (row_qm_q)
      4'd2:    row_len = {1'b0, row_e_q[15:1]};
      4'd4:    row_len = {2'b0, row_e_q[15:2]};
      4'd6:    row_len = {1'b0, third[31:17]};
      4'd8:    row_len = {3'b0, row_e_q[15:3]};
      default: row_len = row_e_q;
    endcase
  end

  always @(posedge clk) begin
    if (choose_q) begin
      ctx_e_q[walk_buf_q]    <= prm_e;
      ctx_qm_q[walk_buf_q]   <= prm_qm;
      ctx_addr_q[walk_buf_q] <= prm_soft_addr;
      ctx_job_q[walk_buf_q]  <= prm_job;
      ctx_eng_q[walk_buf_q]  <= walk_eng_q;
    end
    if (row_load_q) begin
      ctx_row_q[walk_buf_q] <= row_len;
    end
  end

  // WALK
  wire                   walk_so_ready;
  wire                   walk_wr_en;
  wire [           14:0] walk_wr_start;
  wire [           63:0] walk_wr_mask;
  wire [          511:0] walk_wr_data;

  mz_sor_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mz_sor_walk_start_i   (choose_q),
      .mz_sor_walk_e_i       (prm_e),
      .mz_sor_walk_k0_i      (prm_k0),
      .mz_sor_walk_ncb_i     (prm_ncb),
      .mz_sor_walk_kp_i      (prm_kp),
      .mz_sor_walk_k_i       (prm_k),
      .mz_sor_walk_zc_i      (prm_zc),
      .mz_sor_walk_done_o    (walk_done),
      .mz_sor_walk_idle_o    (walk_idle),
      .mz_sor_walk_so_valid_i(walking_q && so_valid),
      .mz_sor_walk_so_ready_o(walk_so_ready),
      .mz_sor_walk_so_data_i (so_data),
      .mz_sor_walk_so_k_i    (so_k),
      .mz_sor_walk_so_count_i(so_count),
      .mz_sor_walk_so_last_i (so_last),
      .mz_sor_walk_wr_en_o   (walk_wr_en),
      .mz_sor_walk_wr_start_o(walk_wr_start),
      .mz_sor_walk_wr_mask_o (walk_wr_mask),
      .mz_sor_walk_wr_data_o (walk_wr_data)
  );

  assign mz_sor_so_ready_o = (walking_q && walk_so_ready) ? walk_sel_q : {NUM_ENGINES{1'b0}};

  // DRAIN START AND WRITE REQUEST
  reg              req_valid_q;
  reg  [     63:0] req_addr_q;
  reg  [     15:0] req_beats_q;
  reg  [      5:0] req_job_q;
  reg  [ENG_W-1:0] req_eng_q;
  wire             done_push_ready;
  wire [      2:0] done_count;
  wire             tps_start = (buf_state_q[drain_buf_q] == BUF_FULL) && tps_rd_idle && !req_valid_q &&
      (done_count < DONE_DEPTH[2:0]);
  wire [     63:0] drain_addr = ctx_addr_q[drain_buf_q];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     16:0] end_offset = {11'd0, drain_addr[5:0]} + {1'b0, ctx_e_q[drain_buf_q]} + 17'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             req_fire = req_valid_q && mz_sor_wrreq_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (tps_start) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tps_start) begin
      req_addr_q  <= {drain_addr[63:6], 6'd0};
      req_beats_q <= {5'd0, end_offset[16:6]};
      req_job_q   <= ctx_job_q[drain_buf_q];
      req_eng_q   <= ctx_eng_q[drain_buf_q];
    end
  end

  assign mz_sor_wrreq_valid_o = req_valid_q;
  assign mz_sor_wrreq_addr_o = req_addr_q;
  assign mz_sor_wrreq_beats_o = req_beats_q;
  assign mz_sor_wrreq_id_o = {1'b0, req_job_q[5:3]};
  assign mz_sor_wrreq_tag_o = {2'b00, 8'd0, req_job_q};

  // BUFFER STATE UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_state_q[0] <= BUF_FREE;
      buf_state_q[1] <= BUF_FREE;
      walk_buf_q     <= 1'b0;
      drain_buf_q    <= 1'b0;
    end else begin
      if (choose_q) begin
        buf_state_q[walk_buf_q] <= BUF_WALK;
      end else if (walk_done) begin
        buf_state_q[walk_buf_q] <= BUF_FULL;
        walk_buf_q              <= !walk_buf_q;
      end
      if (tps_start) begin
        buf_state_q[drain_buf_q] <= BUF_DRAIN;
      end else if (tps_rd_done) begin
        buf_state_q[drain_buf_q] <= BUF_FREE;
        drain_buf_q              <= !drain_buf_q;
      end
    end
  end

  // TRANSMIT BUFFERS
  reg              read_buf_q;  // buffer read in the last cycle
  wire             tps_rd_en;
  wire [     14:0] tps_rd_start;
  wire [     1023:0] buf_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buf_q <= 1'b0;
    end else begin
      read_buf_q <= drain_buf_q;
    end
  end

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_buf
      mz_lane_buf u_buf (
          .clk                  (clk),
          .mz_lane_buf_wr_en_i   (walk_wr_en && (walk_buf_q == half)),
          .mz_lane_buf_wr_start_i(walk_wr_start),
          .mz_lane_buf_wr_mask_i (walk_wr_mask),
          .mz_lane_buf_wr_data_i (walk_wr_data),
          .mz_lane_buf_rd_en_i   (tps_rd_en && (drain_buf_q == half)),
          .mz_lane_buf_rd_start_i(tps_rd_start),
          .mz_lane_buf_rd_data_o (buf_rd_data[half*512+:512])
      );
    end
  endgenerate

  // DRAIN
  wire         beat_valid;
  wire         beat_ready;
  wire [511:0] beat_data;
  wire [  6:0] beat_count;
  wire         beat_last;
  wire [  5:0] beat_offset;
  wire         tps_idle;

  mz_sor_tps u_tps (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_sor_tps_start_i      (tps_start),
      .mz_sor_tps_row_len_i    (ctx_row_q[drain_buf_q]),
      .mz_sor_tps_qm_i         (ctx_qm_q[drain_buf_q]),
      .mz_sor_tps_offset_i     (drain_addr[5:0]),
      .mz_sor_tps_rd_done_o    (tps_rd_done),
      .mz_sor_tps_rd_idle_o    (tps_rd_idle),
      .mz_sor_tps_rd_en_o      (tps_rd_en),
      .mz_sor_tps_rd_start_o   (tps_rd_start),
      .mz_sor_tps_rd_data_i    (read_buf_q ? buf_rd_data[1023:512] : buf_rd_data[511:0]),
      .mz_sor_tps_beat_valid_o (beat_valid),
      .mz_sor_tps_beat_ready_i (beat_ready),
      .mz_sor_tps_beat_data_o  (beat_data),
      .mz_sor_tps_beat_count_o (beat_count),
      .mz_sor_tps_beat_last_o  (beat_last),
      .mz_sor_tps_beat_offset_o(beat_offset),
      .mz_sor_tps_idle_o       (tps_idle)
  );

  // PACKER
  wire pack_idle;

  mz_sor_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_sor_pack_in_valid_i (beat_valid),
      .mz_sor_pack_in_ready_o (beat_ready),
      .mz_sor_pack_in_data_i  (beat_data),
      .mz_sor_pack_in_count_i (beat_count),
      .mz_sor_pack_in_last_i  (beat_last),
      .mz_sor_pack_in_offset_i(beat_offset),
      .mz_sor_pack_wr_valid_o (mz_sor_wr_valid_o),
      .mz_sor_pack_wr_ready_i (mz_sor_wr_ready_i),
      .mz_sor_pack_wr_data_o  (mz_sor_wr_data_o),
      .mz_sor_pack_wr_strb_o  (mz_sor_wr_strb_o),
      .mz_sor_pack_idle_o     (pack_idle)
  );

  // DONE
  // The DMA issues this client's requests in order, so the oldest accepted request is the one
  // each issued pulse closes.
  wire             done_pop_valid;
  wire [ENG_W-1:0] done_eng;

  mz_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH(ENG_W)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_fire),
      .push_ready(done_push_ready),
      .push_data (req_eng_q),
      .pop_valid (done_pop_valid),
      .pop_ready (mz_sor_wrreq_issued_i),
      .pop_data  (done_eng),
      .count     (done_count)
  );

  wire             done_fire = done_pop_valid && mz_sor_wrreq_issued_i;
  wire [NUM_ENGINES-1:0] done_select;

  generate
    for (eng = 0; eng < NUM_ENGINES; eng = eng + 1) begin : g_done
      assign done_select[eng] = done_fire && (done_eng == eng);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= {NUM_ENGINES{1'b0}};
      mz_sor_done_o <= {NUM_ENGINES{1'b0}};
    end else begin
      held_q        <= (held_q | (choose ? winner : {NUM_ENGINES{1'b0}})) & ~done_select;
      mz_sor_done_o <= done_select;
    end
  end

  // A queue-0 block keeps the DMA priority from its first chunk offered until its done.
  assign mz_sor_urgent_o = |(eng_q0 & (waiting | held_q));

  assign mz_sor_idle_o = (held_q == {NUM_ENGINES{1'b0}}) && !choose_q && walk_idle &&
      (buf_state_q[0] == BUF_FREE) && (buf_state_q[1] == BUF_FREE) && tps_idle && pack_idle &&
      !req_valid_q && (done_count == 3'd0);

  wire unused = done_push_ready | (|third[16:0]);

endmodule
