// Soft readout: extrinsic values of the circular buffer, gathered by column and sent in chunks of up to 64 positions.
module mz_dec_soft #(
    parameter integer LANES  = 384,
    parameter integer HARQ_W = 8,
    parameter integer LLR_W  = 8,
    parameter integer APP_W  = HARQ_W + 2,  // derived, never overridden
    parameter integer MAXP   = 384 / LANES  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // readout setup, configuration stable during the readout
    input wire        mz_dec_soft_start_i,
    input wire [ 8:0] mz_dec_soft_zc_i,
    input wire [ 1:0] mz_dec_soft_log2p_i,
    input wire [15:0] mz_dec_soft_ncb_i,
    input wire [ 6:0] mz_dec_soft_cols_i,   // columns loaded from the input buffer

    // read issue
    input  wire mz_dec_soft_issue_i,
    input  wire mz_dec_soft_issue_first_i,  // first word of a column
    input  wire mz_dec_soft_issue_last_i,   // last word of a column
    output wire mz_dec_soft_credit_o,       // the first word of a column may issue

    // words at s3, APP values through the shifter and the input-buffer word of the same column
    input wire                    mz_dec_soft_word_valid_i,
    input wire [             1:0] mz_dec_soft_word_i,
    input wire [ LANES*APP_W-1:0] mz_dec_soft_app_i,
    input wire [LANES*HARQ_W-1:0] mz_dec_soft_input_i,

    // chunks
    output wire         mz_dec_soft_so_valid_o,
    input  wire         mz_dec_soft_so_ready_i,
    output wire [511:0] mz_dec_soft_so_data_o,
    output wire [ 15:0] mz_dec_soft_so_k_o,
    output wire [  6:0] mz_dec_soft_so_count_o,
    output wire         mz_dec_soft_so_last_o,
    output wire         mz_dec_soft_so_done_o    // last chunk taken
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHUNK = MZ_SOFT_LLRS;
  localparam integer COL_W = LANES * MAXP;  // 384, the largest Zc
  localparam integer PIECES = COL_W / CHUNK;
  localparam integer CHUNK_W = CHUNK * LLR_W;
  localparam integer DIFF_W = APP_W + 1;
  localparam integer QUEUE = 5;
  localparam integer OCC_W = 3;
  localparam integer DEBT_W = 4;
  localparam [OCC_W-1:0] QUEUE_FULL = QUEUE[OCC_W-1:0];
  localparam [DEBT_W:0] RESERVE_MAX = QUEUE[DEBT_W:0];
  localparam signed [DIFF_W-1:0] SOFT_MAX = (1 <<< (LLR_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] SOFT_MIN = -SOFT_MAX;

  generate
    if (LLR_W < 6 || LLR_W > 8) begin : g_llr_w_out_of_range
      mz_dec_soft_llr_w_out_of_range u_error ();
    end
  endgenerate

  genvar lane;
  genvar position;
  genvar piece;
  genvar slot;

  function [8:0] column_length;
    input [15:0] remain;
    input [8:0] zc;
    begin
      column_length = (remain > {7'd0, zc}) ? zc : remain[8:0];
    end
  endfunction

  // The low bits of the rounded length are dropped by the divide by 64.
  /* verilator lint_off UNUSEDSIGNAL */
  function [2:0] chunk_count;
    input [8:0] length;
    reg [8:0] rounded;
    begin
      rounded = length + 9'd63;
      chunk_count = rounded[8:6];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // EXTRINSIC VALUE PER LANE
  wire [LANES*LLR_W-1:0] lane_soft;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [DIFF_W-1:0] app = {mz_dec_soft_app_i[lane*APP_W+APP_W-1], mz_dec_soft_app_i[lane*APP_W+:APP_W]};
      wire signed [DIFF_W-1:0] llr = {
        {(DIFF_W - HARQ_W) {mz_dec_soft_input_i[lane*HARQ_W+HARQ_W-1]}}, mz_dec_soft_input_i[lane*HARQ_W+:HARQ_W]
      };
      wire signed [DIFF_W-1:0] diff = app - llr;
      // The saturated value fits LLR_W bits, so its upper sign bits are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIFF_W-1:0] limited = (diff > SOFT_MAX) ? SOFT_MAX : (diff < SOFT_MIN) ? SOFT_MIN : diff;
      /* verilator lint_on UNUSEDSIGNAL */

      assign lane_soft[lane*LLR_W+:LLR_W] = limited[LLR_W-1:0];
    end
  endgenerate

  // GATHER
  // Position b of a column is lane b / P of word b mod P.
  wire [1:0] last_word = (mz_dec_soft_log2p_i == 2'd0) ? 2'd0 : (mz_dec_soft_log2p_i == 2'd1) ? 2'd1 : 2'd3;
  wire column_done = mz_dec_soft_word_valid_i && (mz_dec_soft_word_i == last_word);
  reg [LLR_W-1:0] gather_q[0:COL_W-1];

  generate
    for (position = 0; position < COL_W; position = position + 1) begin : g_gather
      wire [LLR_W-1:0] one_pass;
      wire [LLR_W-1:0] two_pass;
      wire [LLR_W-1:0] four_pass;
      wire             one_take = (position < LANES) && (mz_dec_soft_word_i == 2'd0);
      localparam integer TWO_WORD = position % 2;
      localparam integer FOUR_WORD = position % 4;
      wire two_take = (mz_dec_soft_word_i == TWO_WORD[1:0]);
      wire four_take = (mz_dec_soft_word_i == FOUR_WORD[1:0]);

      if (position < LANES) begin : g_p1
        assign one_pass = lane_soft[position*LLR_W+:LLR_W];
      end else begin : g_p1_none
        assign one_pass = {LLR_W{1'b0}};
      end
      if (MAXP >= 2 && position / 2 < LANES) begin : g_p2
        assign two_pass = lane_soft[(position/2)*LLR_W+:LLR_W];
      end else begin : g_p2_none
        assign two_pass = {LLR_W{1'b0}};
      end
      if (MAXP >= 4) begin : g_p4
        assign four_pass = lane_soft[(position/4)*LLR_W+:LLR_W];
      end else begin : g_p4_none
        assign four_pass = {LLR_W{1'b0}};
      end

      always @(posedge clk) begin
        if (mz_dec_soft_word_valid_i) begin
          if (mz_dec_soft_log2p_i == 2'd0 && one_take) begin
            gather_q[position] <= one_pass;
          end else if (mz_dec_soft_log2p_i == 2'd1 && two_take) begin
            gather_q[position] <= two_pass;
          end else if (mz_dec_soft_log2p_i == 2'd2 && four_take) begin
            gather_q[position] <= four_pass;
          end
        end
      end
    end
  endgenerate

  // COLUMN STATE
  // A landed column is pushed into the chunk queue one aligned 64-position piece a cycle.
  reg [6:0] land_col_q;
  reg [15:0] land_remain_q;  // NCB - k of the next column to land
  reg [2:0] gather_left_q;  // chunks of the column in the gather register
  reg [8:0] col_left_q;
  reg [2:0] piece_q;
  reg col_zero_q;
  reg col_last_q;
  reg [15:0] push_k_q;

  wire [OCC_W-1:0] occupancy;
  wire push = (gather_left_q != 3'd0) && (occupancy != QUEUE_FULL);
  wire [6:0] push_count = (col_left_q > 9'd64) ? 7'd64 : col_left_q[6:0];
  wire push_last = col_last_q && (col_left_q <= 9'd64);
  wire [8:0] land_length = column_length(land_remain_q, mz_dec_soft_zc_i);
  wire [2:0] gather_left_next = column_done ? chunk_count(land_length) : push ? gather_left_q - 3'd1 : gather_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_col_q    <= 7'd0;
      land_remain_q <= 16'd0;
      gather_left_q <= 3'd0;
      col_left_q    <= 9'd0;
      piece_q       <= 3'd0;
      col_zero_q    <= 1'b0;
      col_last_q    <= 1'b0;
      push_k_q      <= 16'd0;
    end else if (mz_dec_soft_start_i) begin
      land_col_q    <= 7'd2;
      land_remain_q <= mz_dec_soft_ncb_i;
      gather_left_q <= 3'd0;
      col_left_q    <= 9'd0;
      piece_q       <= 3'd0;
      col_zero_q    <= 1'b0;
      col_last_q    <= 1'b0;
      push_k_q      <= 16'd0;
    end else begin
      if (push) begin
        push_k_q <= push_k_q + {9'd0, push_count};
      end
      if (column_done) begin
        land_col_q    <= land_col_q + 7'd1;
        land_remain_q <= land_remain_q - {7'd0, land_length};
        gather_left_q <= gather_left_next;
        col_left_q    <= land_length;
        piece_q       <= 3'd0;
        col_zero_q    <= (land_col_q >= mz_dec_soft_cols_i);
        col_last_q    <= (land_remain_q <= {7'd0, mz_dec_soft_zc_i});
      end else if (push) begin
        gather_left_q <= gather_left_next;
        col_left_q    <= col_left_q - {2'd0, push_count};
        piece_q       <= piece_q + 3'd1;
      end
    end
  end

  // CHUNK SELECT
  wire [CHUNK_W-1:0] pieces    [0:PIECES-1];
  wire [CHUNK_W-1:0] selected  [  0:PIECES];
  wire [  CHUNK-1:0] push_mask;
  wire [CHUNK_W-1:0] push_data;

  assign selected[0] = {CHUNK_W{1'b0}};

  generate
    for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_piece
      for (position = 0; position < CHUNK; position = position + 1) begin : g_position
        assign pieces[piece][position*LLR_W+:LLR_W] = gather_q[piece*CHUNK+position];
      end
      assign selected[piece+1] = selected[piece] | (pieces[piece] & {CHUNK_W{piece_q == piece}});
    end
    for (position = 0; position < CHUNK; position = position + 1) begin : g_mask
      assign push_mask[position] = !col_zero_q && (push_count > position);
      assign push_data[position*LLR_W+:LLR_W] = selected[PIECES][position*LLR_W+:LLR_W] & {LLR_W{push_mask[position]}};
    end
  endgenerate

  // CHUNK QUEUE
  // The head entry drives the port. An entry is written either by a push or by the entry behind it.
  reg [CHUNK_W-1:0] queue_data_q[0:QUEUE-1];
  reg [15:0] queue_k_q[0:QUEUE-1];
  reg [6:0] queue_count_q[0:QUEUE-1];
  reg [QUEUE-1:0] queue_last_q;
  reg [OCC_W-1:0] occupancy_q;

  wire pop = (occupancy_q != {OCC_W{1'b0}}) && mz_dec_soft_so_ready_i;
  wire [OCC_W-1:0] push_slot = occupancy_q - {{(OCC_W - 1) {1'b0}}, pop};
  wire [OCC_W-1:0] occupancy_next = occupancy_q + {{(OCC_W - 1) {1'b0}}, push} - {{(OCC_W - 1) {1'b0}}, pop};

  assign occupancy = occupancy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= {OCC_W{1'b0}};
    end else begin
      occupancy_q <= occupancy_next;
    end
  end

  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_slot
      wire [CHUNK_W-1:0] behind_data;
      wire [       15:0] behind_k;
      wire [        6:0] behind_count;
      wire               behind_last;

      if (slot < QUEUE - 1) begin : g_behind
        assign behind_data  = queue_data_q[slot+1];
        assign behind_k     = queue_k_q[slot+1];
        assign behind_count = queue_count_q[slot+1];
        assign behind_last  = queue_last_q[slot+1];
      end else begin : g_behind_none
        assign behind_data  = {CHUNK_W{1'b0}};
        assign behind_k     = 16'd0;
        assign behind_count = 7'd0;
        assign behind_last  = 1'b0;
      end

      always @(posedge clk) begin
        if (push && push_slot == slot) begin
          queue_data_q[slot]  <= push_data;
          queue_k_q[slot]     <= push_k_q;
          queue_count_q[slot] <= push_count;
          queue_last_q[slot]  <= push_last;
        end else if (pop) begin
          queue_data_q[slot]  <= behind_data;
          queue_k_q[slot]     <= behind_k;
          queue_count_q[slot] <= behind_count;
          queue_last_q[slot]  <= behind_last;
        end
      end
    end
    for (position = 0; position < CHUNK; position = position + 1) begin : g_extend
      assign mz_dec_soft_so_data_o[position*8+:8] = {
        {(8 - LLR_W) {queue_data_q[0][position*LLR_W+LLR_W-1]}}, queue_data_q[0][position*LLR_W+:LLR_W]
      };
    end
  endgenerate

  assign mz_dec_soft_so_valid_o = (occupancy_q != {OCC_W{1'b0}});
  assign mz_dec_soft_so_k_o     = queue_k_q[0];
  assign mz_dec_soft_so_count_o = queue_count_q[0];
  assign mz_dec_soft_so_last_o  = queue_last_q[0];
  assign mz_dec_soft_so_done_o  = pop && queue_last_q[0];

  // ISSUE CREDIT
  // A column lands three cycles after its first word issues, and the pieces of the column before it
  // must have left the gather register by then. Every chunk issued but not pushed also keeps a queue
  // entry in reserve, so the pushes never wait on the port and the landing times hold. A column whose
  // pushes waited before the reserve covered it holds back the next one through the reserve alone,
  // because the queue never drains while the gather register has pieces to push. The credit is formed
  // from the next state and registered, to keep it off the front of the read issue.
  reg [15:0] issue_remain_q;  // NCB - k of the next column to issue
  reg [DEBT_W-1:0] debt_q;
  reg [2:0] wait_q;
  reg [2:0] issue_chunks_q;
  reg credit_q;

  wire [8:0] issue_length = column_length(issue_remain_q, mz_dec_soft_zc_i);
  wire [2:0] issue_chunks = chunk_count(issue_length);
  wire [2:0] column_chunks = mz_dec_soft_issue_first_i ? issue_chunks : issue_chunks_q;
  wire issue_first = mz_dec_soft_issue_i && mz_dec_soft_issue_first_i;
  wire issue_last = mz_dec_soft_issue_i && mz_dec_soft_issue_last_i;
  wire [2:0] wait_next = issue_last ? column_chunks - 3'd1 : (wait_q != 3'd0) ? wait_q - 3'd1 : 3'd0;
  wire [DEBT_W-1:0] debt_next = debt_q + (issue_first ? {{(DEBT_W - 3) {1'b0}}, issue_chunks} : {DEBT_W{1'b0}}) -
      {{(DEBT_W - 1) {1'b0}}, push};
  wire [DEBT_W:0] reserved_next = {1'b0, debt_next} + {{(DEBT_W + 1 - OCC_W) {1'b0}}, occupancy_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_remain_q <= 16'd0;
      debt_q         <= {DEBT_W{1'b0}};
      wait_q         <= 3'd0;
      issue_chunks_q <= 3'd0;
      credit_q       <= 1'b0;
    end else if (mz_dec_soft_start_i) begin
      issue_remain_q <= mz_dec_soft_ncb_i;
      debt_q         <= {DEBT_W{1'b0}};
      wait_q         <= 3'd0;
      issue_chunks_q <= 3'd0;
      credit_q       <= 1'b1;
    end else begin
      if (issue_first) begin
        issue_remain_q <= issue_remain_q - {7'd0, issue_length};
        issue_chunks_q <= issue_chunks;
      end
      debt_q   <= debt_next;
      wait_q   <= wait_next;
      credit_q <= (wait_next == 3'd0) && (reserved_next <= RESERVE_MAX);
    end
  end

  assign mz_dec_soft_credit_o = credit_q;

endmodule
