// Code-block group boundaries of a job from the shared group divider.
module mz_tbm_groups (
    input  wire        clk,
    input  wire        rst_n,

    // JOB
    input  wire        mz_tbm_groups_in_valid_i,
    output wire        mz_tbm_groups_in_ready_o,
    input  wire [ 5:0] mz_tbm_groups_in_job_i,
    input  wire [ 7:0] mz_tbm_groups_in_c_i,
    input  wire [ 3:0] mz_tbm_groups_in_n_i,
    input  wire [ 7:0] mz_tbm_groups_in_carried_i,

    // RESULT
    output reg         mz_tbm_groups_out_valid_o,  // pulse
    output reg  [ 5:0] mz_tbm_groups_out_job_o,
    output reg  [63:0] mz_tbm_groups_out_ends_o,  // group m ends before block ends[m]
    output reg  [63:0] mz_tbm_groups_out_sched_ends_o,  // scheduled blocks up to the end of group m
    output reg  [63:0] mz_tbm_groups_out_offsets_o,  // r - j inside carried group m
    output wire        mz_tbm_groups_idle_o
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DIVIDE = 2'd1;
  localparam [1:0] ST_WALK = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg  [1:0] state_q;
  reg  [5:0] job_q;
  reg  [7:0] carried_q;
  reg  [2:0] group_q;
  reg  [7:0] start_q;
  reg  [7:0] sched_q;

  // GROUP DIVISION
  wire       accept = (state_q == ST_IDLE) && mz_tbm_groups_in_valid_i;
  wire       divide_done;
  wire [3:0] m;  // min(N, C)
  wire [7:0] k2;  // floor(C / M)
  wire [3:0] m1;  // C mod M

  mz_cbg_divide u_divide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_cbg_divide_start_i(accept),
      .mz_cbg_divide_c_i    (mz_tbm_groups_in_c_i),
      .mz_cbg_divide_n_i    (mz_tbm_groups_in_n_i),
      .mz_cbg_divide_done_o (divide_done),
      .mz_cbg_divide_m_o    (m),
      .mz_cbg_divide_k2_o   (k2),
      .mz_cbg_divide_m1_o   (m1)
  );

  // GROUP SIZE
  wire [7:0] size = ({1'b0, group_q} >= m) ? 8'd0 : ({1'b0, group_q} < m1) ? (k2 + 8'd1) : k2;
  wire [7:0] end_block = start_q + size;
  wire [7:0] sched_end = carried_q[group_q] ? (sched_q + size) : sched_q;

  assign mz_tbm_groups_in_ready_o = (state_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                        <= ST_IDLE;
      job_q                          <= 6'd0;
      carried_q                      <= 8'd0;
      group_q                        <= 3'd0;
      start_q                        <= 8'd0;
      sched_q                        <= 8'd0;
      mz_tbm_groups_out_valid_o      <= 1'b0;
      mz_tbm_groups_out_job_o        <= 6'd0;
      mz_tbm_groups_out_ends_o       <= 64'd0;
      mz_tbm_groups_out_sched_ends_o <= 64'd0;
      mz_tbm_groups_out_offsets_o    <= 64'd0;
    end else begin
      mz_tbm_groups_out_valid_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (mz_tbm_groups_in_valid_i) begin
            job_q     <= mz_tbm_groups_in_job_i;
            carried_q <= mz_tbm_groups_in_carried_i;
            state_q   <= ST_DIVIDE;
          end
        end
        ST_DIVIDE: begin
          group_q <= 3'd0;
          start_q <= 8'd0;
          sched_q <= 8'd0;
          if (divide_done) begin
            state_q <= ST_WALK;
          end
        end
        ST_WALK: begin
          // One group a cycle, shifted in from the top so that group 0 ends in the low byte.
          mz_tbm_groups_out_ends_o       <= {end_block, mz_tbm_groups_out_ends_o[63:8]};
          mz_tbm_groups_out_sched_ends_o <= {sched_end, mz_tbm_groups_out_sched_ends_o[63:8]};
          mz_tbm_groups_out_offsets_o    <= {start_q - sched_q, mz_tbm_groups_out_offsets_o[63:8]};
          start_q                        <= end_block;
          sched_q                        <= sched_end;
          group_q                        <= group_q + 3'd1;
          if (group_q == 3'd7) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          mz_tbm_groups_out_valid_o <= 1'b1;
          mz_tbm_groups_out_job_o   <= job_q;
          state_q                   <= ST_IDLE;
        end
      endcase
    end
  end

  assign mz_tbm_groups_idle_o = (state_q == ST_IDLE) && !mz_tbm_groups_out_valid_o;

endmodule
