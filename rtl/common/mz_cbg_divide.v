// Code-block group count M, size K2 and longer-group count M1 of a transport block.
module mz_cbg_divide (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       mz_cbg_divide_start_i,  // pulse
    input  wire [7:0] mz_cbg_divide_c_i,
    input  wire [3:0] mz_cbg_divide_n_i,
    output reg        mz_cbg_divide_done_o,   // pulse, five cycles after the start
    output reg  [3:0] mz_cbg_divide_m_o,      // min(N, C)
    output wire [7:0] mz_cbg_divide_k2_o,     // floor(C / M)
    output wire [3:0] mz_cbg_divide_m1_o      // C mod M
);

  localparam C_W = 8;
  localparam M_W = 4;
  localparam STEPS = 4;  // two quotient bits a step
  localparam STEP_W = 2;

  reg              busy_q;
  reg [STEP_W-1:0] step_q;
  reg [   C_W-1:0] dividend_q;  // dividend bits not yet taken above the quotient bits formed
  reg [   M_W-1:0] remainder_q;

  // RESTORING STEP
  // The remainder stays below M, so the difference fits in M_W bits. With M = 0 every step takes.
  function [M_W:0] subtract_step;  // {quotient bit, remainder}
    input [M_W:0] value;
    input [M_W-1:0] divisor;
    begin
      if (value >= {1'b0, divisor}) begin
        subtract_step = {1'b1, value[M_W-1:0] - divisor};
      end else begin
        subtract_step = {1'b0, value[M_W-1:0]};
      end
    end
  endfunction

  wire [M_W:0] high_step = subtract_step({remainder_q, dividend_q[C_W-1]}, mz_cbg_divide_m_o);
  wire [M_W:0] low_step = subtract_step({high_step[M_W-1:0], dividend_q[C_W-2]}, mz_cbg_divide_m_o);

  // GROUP COUNT
  wire [M_W-1:0] groups = ({4'd0, mz_cbg_divide_n_i} < mz_cbg_divide_c_i) ? mz_cbg_divide_n_i :
      mz_cbg_divide_c_i[M_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q               <= 1'b0;
      step_q               <= {STEP_W{1'b0}};
      dividend_q           <= {C_W{1'b0}};
      remainder_q          <= {M_W{1'b0}};
      mz_cbg_divide_m_o    <= {M_W{1'b0}};
      mz_cbg_divide_done_o <= 1'b0;
    end else begin
      mz_cbg_divide_done_o <= 1'b0;
      if (mz_cbg_divide_start_i) begin
        busy_q            <= 1'b1;
        step_q            <= {STEP_W{1'b0}};
        dividend_q        <= mz_cbg_divide_c_i;
        remainder_q       <= {M_W{1'b0}};
        mz_cbg_divide_m_o <= groups;
      end else if (busy_q) begin
        dividend_q  <= {dividend_q[C_W-3:0], high_step[M_W], low_step[M_W]};
        remainder_q <= low_step[M_W-1:0];
        step_q      <= step_q + 1'b1;
        if (step_q == STEPS[STEP_W-1:0] - 1'b1) begin
          busy_q               <= 1'b0;
          mz_cbg_divide_done_o <= 1'b1;
        end
      end
    end
  end

  // RESULT
  // Both hold from the done pulse to the next start.
  assign mz_cbg_divide_k2_o = dividend_q;
  assign mz_cbg_divide_m1_o = remainder_q;

endmodule
