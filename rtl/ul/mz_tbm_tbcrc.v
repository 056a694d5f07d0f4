// Transport-block CRC term of one code block: its partial remainder times x^(S(C-1-r)) mod g.
module mz_tbm_tbcrc #(
    parameter DEPTH = 4
) (
    input  wire        clk,
    input  wire        rst_n,

    // CODE BLOCK REMAINDERS
    input  wire        mz_tbm_tbcrc_in_valid_i,
    output wire        mz_tbm_tbcrc_in_ready_o,
    input  wire [ 5:0] mz_tbm_tbcrc_in_job_i,
    input  wire [ 7:0] mz_tbm_tbcrc_in_cb_i,
    input  wire [ 7:0] mz_tbm_tbcrc_in_c_i,
    input  wire [15:0] mz_tbm_tbcrc_in_seg_i,
    input  wire [ 1:0] mz_tbm_tbcrc_in_sel_i,
    input  wire [23:0] mz_tbm_tbcrc_in_crc_i,
    input  wire        mz_tbm_tbcrc_in_pass_i,

    // TERMS
    output reg         mz_tbm_tbcrc_out_valid_o,  // pulse
    output reg  [ 5:0] mz_tbm_tbcrc_out_job_o,
    output reg  [23:0] mz_tbm_tbcrc_out_term_o,
    output reg  [ 7:0] mz_tbm_tbcrc_out_cb_o,
    output reg         mz_tbm_tbcrc_out_pass_o,
    output wire        mz_tbm_tbcrc_idle_o
);

`include "mz_defs.vh"

  localparam ENTRY_W = 6 + 8 + 8 + 16 + 2 + 24 + 1;
  localparam EXP_W = 24;
  localparam STEP_W = 5;
  localparam COUNT_W = $clog2(DEPTH + 1);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_EXPONENT = 2'd1;
  localparam [1:0] ST_POWER = 2'd2;
  localparam [1:0] ST_TERM = 2'd3;

  // INPUT QUEUE
  wire               queue_valid;
  reg                queue_pop;
  wire [ENTRY_W-1:0] queue_data;
  wire [COUNT_W-1:0] queue_count_unused;

  mz_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_tbm_tbcrc_in_valid_i),
      .push_ready(mz_tbm_tbcrc_in_ready_o),
      .push_data ({
        mz_tbm_tbcrc_in_job_i,
        mz_tbm_tbcrc_in_cb_i,
        mz_tbm_tbcrc_in_c_i,
        mz_tbm_tbcrc_in_seg_i,
        mz_tbm_tbcrc_in_sel_i,
        mz_tbm_tbcrc_in_crc_i,
        mz_tbm_tbcrc_in_pass_i
      }),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_data),
      .count     (queue_count_unused)
  );

  wire [ 5:0] head_job = queue_data[ENTRY_W-1-:6];
  wire [ 7:0] head_cb = queue_data[ENTRY_W-7-:8];
  wire [ 7:0] head_c = queue_data[ENTRY_W-15-:8];
  wire [15:0] head_seg = queue_data[ENTRY_W-23-:16];
  wire [ 1:0] head_sel = queue_data[ENTRY_W-39-:2];
  wire [23:0] head_crc = queue_data[24:1];
  wire        head_pass = queue_data[0];

  // Blocks after r in the transport block; an index past C - 1 is taken as the last block.
  wire [ 7:0] blocks_after = (head_cb < head_c) ? (head_c - 8'd1 - head_cb) : 8'd0;

  // SQUARE AND MULTIPLY
  reg  [           1:0] state_q;
  reg  [           5:0] job_q;
  reg  [           7:0] cb_q;
  reg                   pass_q;
  reg  [           1:0] sel_q;
  reg  [          23:0] crc_q;
  reg  [          15:0] seg_q;
  reg  [           7:0] after_q;
  reg  [     EXP_W-1:0] exponent_q;
  reg  [    STEP_W-1:0] step_q;
  reg  [          23:0] power_q;
  wire [          23:0] mul_a = (state_q == ST_TERM) ? crc_q : power_q;
  wire [          23:0] mul_p;
  wire [          23:0] times_x;
  wire                  top_bit = (sel_q == MZ_CRC_16) ? mul_p[15] : mul_p[23];
  wire [          23:0] generator = (sel_q == MZ_CRC_24A) ? 24'h864CFB :
      (sel_q == MZ_CRC_24B) ? 24'h800063 : 24'h001021;
  wire [          23:0] shifted = (sel_q == MZ_CRC_16) ? {8'd0, mul_p[14:0], 1'b0} :
      {mul_p[22:0], 1'b0};

  assign times_x = top_bit ? (shifted ^ generator) : shifted;

  mz_tbm_gfmul u_mul (
      .mz_tbm_gfmul_sel_i(sel_q),
      .mz_tbm_gfmul_a_i  (mul_a),
      .mz_tbm_gfmul_b_i  (power_q),
      .mz_tbm_gfmul_p_o  (mul_p)
  );

  always @(*) begin
    queue_pop = (state_q == ST_IDLE) && queue_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                  <= ST_IDLE;
      job_q                    <= 6'd0;
      cb_q                     <= 8'd0;
      pass_q                   <= 1'b0;
      sel_q                    <= 2'd0;
      crc_q                    <= 24'd0;
      seg_q                    <= 16'd0;
      after_q                  <= 8'd0;
      exponent_q               <= {EXP_W{1'b0}};
      step_q                   <= {STEP_W{1'b0}};
      power_q                  <= 24'd0;
      mz_tbm_tbcrc_out_valid_o <= 1'b0;
      mz_tbm_tbcrc_out_job_o   <= 6'd0;
      mz_tbm_tbcrc_out_term_o  <= 24'd0;
      mz_tbm_tbcrc_out_cb_o    <= 8'd0;
      mz_tbm_tbcrc_out_pass_o  <= 1'b0;
    end else begin
      mz_tbm_tbcrc_out_valid_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (queue_valid) begin
            job_q   <= head_job;
            cb_q    <= head_cb;
            pass_q  <= head_pass;
            sel_q   <= head_sel;
            crc_q   <= head_crc;
            seg_q   <= head_seg;
            after_q <= blocks_after;
            state_q <= ST_EXPONENT;
          end
        end
        ST_EXPONENT: begin
          exponent_q <= seg_q * after_q;
          step_q     <= EXP_W[STEP_W-1:0] - 1'b1;
          power_q    <= 24'd1;
          state_q    <= ST_POWER;
        end
        ST_POWER: begin
          // Most significant exponent bit first: square, then times x when the bit is set.
          power_q    <= exponent_q[EXP_W-1] ? times_x : mul_p;
          exponent_q <= exponent_q << 1;
          step_q     <= step_q - 1'b1;
          if (step_q == {STEP_W{1'b0}}) begin
            state_q <= ST_TERM;
          end
        end
        default: begin
          mz_tbm_tbcrc_out_valid_o <= 1'b1;
          mz_tbm_tbcrc_out_job_o   <= job_q;
          mz_tbm_tbcrc_out_term_o  <= mul_p;
          mz_tbm_tbcrc_out_cb_o    <= cb_q;
          mz_tbm_tbcrc_out_pass_o  <= pass_q;
          state_q                  <= ST_IDLE;
        end
      endcase
    end
  end

  assign mz_tbm_tbcrc_idle_o = (state_q == ST_IDLE) && !queue_valid && !mz_tbm_tbcrc_out_valid_o;

endmodule
