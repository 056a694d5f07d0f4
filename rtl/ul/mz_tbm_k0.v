// Starting position k0 of a job by a shift-subtract division of a Ncb by N.
module mz_tbm_k0 (
    input  wire        clk,
    input  wire        rst_n,

    // JOB
    input  wire        mz_tbm_k0_in_valid_i,
    output wire        mz_tbm_k0_in_ready_o,
    input  wire [ 5:0] mz_tbm_k0_in_job_i,
    input  wire [ 1:0] mz_tbm_k0_in_rv_i,
    input  wire        mz_tbm_k0_in_bg_i,     // 1 for base graph 2
    input  wire [15:0] mz_tbm_k0_in_ncb_i,
    input  wire [ 8:0] mz_tbm_k0_in_zc_i,

    // RESULT
    output reg         mz_tbm_k0_out_valid_o,  // pulse
    output reg  [ 5:0] mz_tbm_k0_out_job_o,
    output reg  [15:0] mz_tbm_k0_out_k0_o,
    output wire        mz_tbm_k0_idle_o
);

  localparam DIVIDEND_W = 22;  // 56 x 65535 fits
  localparam DIVISOR_W = 15;  // 66 x 384
  localparam QUOTIENT_W = 6;  // a <= 56 and Ncb <= N
  localparam STEP_W = 3;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_DIVIDE = 2'd2;
  localparam [1:0] ST_SCALE = 2'd3;

  reg  [           1:0] state_q;
  reg  [           5:0] job_q;
  reg  [           1:0] rv_q;
  reg                   bg_q;
  reg  [          15:0] ncb_q;
  reg  [           8:0] zc_q;
  reg  [DIVIDEND_W-1:0] remainder_q;
  reg  [ DIVISOR_W-1:0] divisor_q;
  reg  [QUOTIENT_W-1:0] quotient_q;
  reg  [    STEP_W-1:0] step_q;

  // NUMERATOR FACTOR
  reg  [           5:0] factor;

  always @(*) begin
    case ({
      bg_q, rv_q
    })
      3'b001:  factor = 6'd17;
      3'b010:  factor = 6'd33;
      3'b011:  factor = 6'd56;
      3'b101:  factor = 6'd13;
      3'b110:  factor = 6'd25;
      3'b111:  factor = 6'd43;
      default: factor = 6'd0;
    endcase
  end

  // N = 66 Zc or 50 Zc
  wire [DIVISOR_W-1:0] zc_wide = {{(DIVISOR_W - 9) {1'b0}}, zc_q};
  wire [DIVISOR_W-1:0] n_bg1 = (zc_wide << 6) + (zc_wide << 1);
  wire [DIVISOR_W-1:0] n_bg2 = (zc_wide << 5) + (zc_wide << 4) + (zc_wide << 1);

  // RESTORING STEP
  wire [DIVIDEND_W-1:0] divisor_shifted = {{(DIVIDEND_W - DIVISOR_W) {1'b0}}, divisor_q} << step_q;
  wire                  take = (remainder_q >= divisor_shifted);

  assign mz_tbm_k0_in_ready_o = (state_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q               <= ST_IDLE;
      job_q                 <= 6'd0;
      rv_q                  <= 2'd0;
      bg_q                  <= 1'b0;
      ncb_q                 <= 16'd0;
      zc_q                  <= 9'd0;
      remainder_q           <= {DIVIDEND_W{1'b0}};
      divisor_q             <= {DIVISOR_W{1'b0}};
      quotient_q            <= {QUOTIENT_W{1'b0}};
      step_q                <= {STEP_W{1'b0}};
      mz_tbm_k0_out_valid_o <= 1'b0;
      mz_tbm_k0_out_job_o   <= 6'd0;
      mz_tbm_k0_out_k0_o    <= 16'd0;
    end else begin
      mz_tbm_k0_out_valid_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (mz_tbm_k0_in_valid_i) begin
            job_q   <= mz_tbm_k0_in_job_i;
            rv_q    <= mz_tbm_k0_in_rv_i;
            bg_q    <= mz_tbm_k0_in_bg_i;
            ncb_q   <= mz_tbm_k0_in_ncb_i;
            zc_q    <= mz_tbm_k0_in_zc_i;
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          remainder_q <= factor * ncb_q;
          divisor_q   <= bg_q ? n_bg2 : n_bg1;
          quotient_q  <= {QUOTIENT_W{1'b0}};
          step_q      <= QUOTIENT_W[STEP_W-1:0] - 1'b1;
          state_q     <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (take) begin
            remainder_q <= remainder_q - divisor_shifted;
          end
          quotient_q[step_q] <= take;
          step_q <= step_q - 1'b1;
          if (step_q == {STEP_W{1'b0}}) begin
            state_q <= ST_SCALE;
          end
        end
        default: begin
          mz_tbm_k0_out_valid_o <= 1'b1;
          mz_tbm_k0_out_job_o   <= job_q;
          mz_tbm_k0_out_k0_o    <= quotient_q * zc_q;
          state_q               <= ST_IDLE;
        end
      endcase
    end
  end

  assign mz_tbm_k0_idle_o = (state_q == ST_IDLE) && !mz_tbm_k0_out_valid_o;

endmodule
