// Iteration decision of the decoder control: pass evaluation, iteration counts, early-decision pass and result counters.
module mz_dct_ed #(
    parameter integer SH_W = 9
) (
    input wire clk,
    input wire rst_n,

    // command
    input wire            mz_dct_ed_cmd_fire_i,
    input wire            mz_dct_ed_cmd_term_i,
    input wire            mz_dct_ed_cmd_ed_i,
    input wire [     7:0] mz_dct_ed_cmd_ed_limit_i,
    input wire [     9:0] mz_dct_ed_cmd_t0_i,
    input wire [     7:0] mz_dct_ed_cmd_td_i,
    input wire [     7:0] mz_dct_ed_cmd_max_iter_i,  // registered
    input wire [SH_W-1:0] mz_dct_ed_zp_i,

    // decode events
    input wire mz_dct_ed_clear_i,    // new code block
    input wire mz_dct_ed_restart_i,  // fallback from the decoder input
    input wire mz_dct_ed_abort_i,

    // phase 1 read issue
    input wire       mz_dct_ed_issue_i,
    input wire [1:0] mz_dct_ed_issue_mode_i,
    input wire       mz_dct_ed_issue_last_i,
    input wire       mz_dct_ed_issue_ipar_i,
    input wire       mz_dct_ed_issue_iter_last_i,
    input wire       mz_dct_ed_iter_begin_i,

    // phase 2 write issue
    input wire mz_dct_ed_write_i,
    input wire mz_dct_ed_write_ipar_i,
    input wire mz_dct_ed_iter_end_i,

    // datapath status and lane counts
    input wire            mz_dct_ed_unsat_i,
    input wire            mz_dct_ed_changed_i,
    input wire [SH_W-1:0] mz_dct_ed_kept_count_i,
    input wire [SH_W-1:0] mz_dct_ed_decide_count_i,
    input wire [SH_W-1:0] mz_dct_ed_reenable_count_i,

    // CRC of the hard bits
    input wire         mz_dct_ed_check_i,      // readout into the CRC alone
    input wire         mz_dct_ed_crc_clear_i,
    input wire [  1:0] mz_dct_ed_crc_sel_i,
    input wire         mz_dct_ed_hb_take_i,
    input wire [127:0] mz_dct_ed_hb_data_i,
    input wire [  7:0] mz_dct_ed_hb_nbits_i,
    input wire         mz_dct_ed_hb_last_i,

    // read pipeline
    output wire mz_dct_ed_eval_sweep_o,
    output wire mz_dct_ed_eval_iter_last_o,
    output wire mz_dct_ed_read_idle_o,

    // iteration decision
    output wire mz_dct_ed_cont_o,  // the next iteration may issue
    output wire mz_dct_ed_passed_o,
    output wire mz_dct_ed_decode_end_o,
    output wire mz_dct_ed_ed_check_o,
    output wire [7:0] mz_dct_ed_iter_started_o,
    output wire [7:0] mz_dct_ed_iter_finished_o,

    // end of a check readout
    output wire        mz_dct_ed_check_end_o,
    output wire        mz_dct_ed_check_restart_o,
    output wire        mz_dct_ed_check_readout_o,
    output wire        mz_dct_ed_crc_zero_o,
    output wire [23:0] mz_dct_ed_crc_o,

    // early-decision pass
    output wire        mz_dct_ed_ed_on_o,
    output wire [10:0] mz_dct_ed_ed_thr_o,
    output wire [ 9:0] mz_dct_ed_ed_t0_o,
    output wire        mz_dct_ed_end_limit_o,
    output wire        mz_dct_ed_end_crc_o,
    output wire [ 7:0] mz_dct_ed_ed_iter_o,
    output wire        mz_dct_ed_fallback_o,

    // result counters
    output wire [31:0] mz_dct_ed_app_writes_o,
    output wire [31:0] mz_dct_ed_decided_sum_o,
    output wire        mz_dct_ed_count_busy_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_SWEEP = 2'd1;

  // The decision of an iteration is taken DRAIN_GAP - 1 cycles after its last write issue, so the next
  // iteration can issue DRAIN_GAP cycles after it.
  localparam integer DECIDE_DELAY = MZ_DEC_DRAIN_GAP - 1;
  localparam integer COUNT_DELAY = 2;  // write issue to its lane counts
  localparam [10:0] THR_MAX = 11'h7FF;

  integer       i;

  wire          clear_decode = mz_dct_ed_clear_i || mz_dct_ed_restart_i;

  // COMMAND
  reg           cmd_term_q;
  reg           cmd_ed_q;
  reg     [7:0] cmd_ed_limit_q;
  reg     [9:0] cmd_t0_q;
  reg     [7:0] cmd_td_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_term_q     <= 1'b0;
      cmd_ed_q       <= 1'b0;
      cmd_ed_limit_q <= 8'd0;
      cmd_t0_q       <= 10'd0;
      cmd_td_q       <= 8'd0;
    end else if (mz_dct_ed_cmd_fire_i) begin
      cmd_term_q     <= mz_dct_ed_cmd_term_i;
      cmd_ed_q       <= mz_dct_ed_cmd_ed_i;
      cmd_ed_limit_q <= mz_dct_ed_cmd_ed_limit_i;
      cmd_t0_q       <= mz_dct_ed_cmd_t0_i;
      cmd_td_q       <= mz_dct_ed_cmd_td_i;
    end
  end

  // Termination and early decision both hold the next iteration until the pass decision is known.
  wire gated = cmd_term_q || cmd_ed_q;

  // READ PIPELINE TAGS
  reg [5:1] tag_valid_q;
  reg [5:1] tag_last_q;
  reg [5:1] tag_ipar_q;
  reg [5:1] tag_iter_last_q;
  reg [1:0] tag_mode_q[1:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 5'd0;
    end else begin
      tag_valid_q <= {tag_valid_q[4:1], mz_dct_ed_issue_i};
    end
  end

  always @(posedge clk) begin
    tag_last_q      <= {tag_last_q[4:1], mz_dct_ed_issue_last_i};
    tag_ipar_q      <= {tag_ipar_q[4:1], mz_dct_ed_issue_ipar_i};
    tag_iter_last_q <= {tag_iter_last_q[4:1], mz_dct_ed_issue_iter_last_i};
    tag_mode_q[1]   <= mz_dct_ed_issue_mode_i;
    for (i = 2; i <= 5; i = i + 1) begin
      tag_mode_q[i] <= tag_mode_q[i-1];
    end
  end

  wire eval = tag_valid_q[5] && tag_last_q[5];
  wire eval_decode = eval && (tag_mode_q[5] == MODE_DECODE);
  wire eval_sweep = eval && (tag_mode_q[5] == MODE_SWEEP);

  // ITERATION BOOKKEEPING
  reg [7:0] iter_started_q;
  reg [7:0] iter_finished_q;
  reg [1:0] unsat_q;
  reg [1:0] changed_q;
  reg cont_q;
  reg [DECIDE_DELAY:1] decide_valid_q;
  reg [DECIDE_DELAY:1] decide_ipar_q;

  wire decide = decide_valid_q[DECIDE_DELAY];
  wire decide_ipar = decide_ipar_q[DECIDE_DELAY];
  wire decide_passed = !unsat_q[decide_ipar] && !changed_q[decide_ipar];
  wire [7:0] finished_next = iter_finished_q + 8'd1;
  wire decide_final = (finished_next >= mz_dct_ed_cmd_max_iter_i);

  // EARLY-DECISION PASS
  // The pass checks every iteration. A passing one goes to the CRC check. The limit switches early
  // decision off while iterations remain, and the decode goes on from the current APP values and
  // messages, unless an abort is pending, which ends the decode there.
  reg ed_pass_q;
  reg fallback_q;
  reg [7:0] ed_iter_q;
  reg [10:0] ed_thr_q;
  wire [7:0] ed_iter_next = ed_iter_q + 8'd1;
  wire ed_limit_hit = ed_pass_q && (ed_iter_next == cmd_ed_limit_q);
  wire ed_check = ed_pass_q && decide_passed;
  wire ed_switch = decide && ed_limit_hit && !decide_passed && !decide_final && !mz_dct_ed_abort_i;
  wire [11:0] ed_thr_sum = {1'b0, ed_thr_q} + {4'd0, cmd_td_q};
  wire decode_end = decide && (decide_final || ed_check || (ed_limit_hit && mz_dct_ed_abort_i) || (cmd_term_q && decide_passed));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= {DECIDE_DELAY{1'b0}};
      decide_ipar_q  <= {DECIDE_DELAY{1'b0}};
    end else begin
      decide_valid_q[1] <= mz_dct_ed_iter_end_i;
      decide_ipar_q[1]  <= mz_dct_ed_write_ipar_i;
      for (i = 2; i <= DECIDE_DELAY; i = i + 1) begin
        decide_valid_q[i] <= decide_valid_q[i-1];
        decide_ipar_q[i]  <= decide_ipar_q[i-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_started_q  <= 8'd0;
      iter_finished_q <= 8'd0;
      ed_iter_q       <= 8'd0;
      ed_thr_q        <= 11'd0;
    end else if (mz_dct_ed_clear_i) begin
      iter_started_q  <= 8'd0;
      iter_finished_q <= 8'd0;
      ed_iter_q       <= 8'd0;
      ed_thr_q        <= {1'b0, cmd_t0_q};
    end else begin
      if (mz_dct_ed_iter_begin_i) begin
        iter_started_q <= iter_started_q + 8'd1;
      end
      if (decide) begin
        iter_finished_q <= finished_next;
      end
      if (decide && ed_pass_q) begin
        ed_iter_q <= ed_iter_next;
        ed_thr_q  <= ed_thr_sum[11] ? THR_MAX : ed_thr_sum[10:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ed_pass_q  <= 1'b0;
      fallback_q <= 1'b0;
    end else if (mz_dct_ed_clear_i) begin
      ed_pass_q  <= cmd_ed_q;
      fallback_q <= 1'b0;
    end else if (mz_dct_ed_restart_i || ed_switch) begin
      ed_pass_q  <= 1'b0;
      fallback_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_q   <= 2'd0;
      changed_q <= 2'd0;
      cont_q    <= 1'b0;
    end else if (clear_decode) begin
      unsat_q   <= 2'd0;
      changed_q <= 2'd0;
      cont_q    <= 1'b1;
    end else begin
      if (mz_dct_ed_iter_begin_i) begin
        cont_q <= !gated;
      end else if (decide && !decode_end) begin
        cont_q <= 1'b1;
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (mz_dct_ed_iter_begin_i && mz_dct_ed_issue_ipar_i == i[0]) begin
          unsat_q[i]   <= 1'b0;
          changed_q[i] <= 1'b0;
        end else begin
          if (eval_decode && tag_ipar_q[5] == i[0] && mz_dct_ed_unsat_i) begin
            unsat_q[i] <= 1'b1;
          end
          if (mz_dct_ed_write_i && mz_dct_ed_write_ipar_i == i[0] && mz_dct_ed_changed_i) begin
            changed_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // CODE BLOCK CRC
  // A check readout that ends with a CRC mismatch restarts from the decoder input while iterations
  // remain, and reads out the hard bits otherwise.
  reg check_end_q;
  wire [23:0] crc_value;

  mz_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (mz_dct_ed_crc_clear_i),
      .valid   (mz_dct_ed_hb_take_i),
      .poly_sel(mz_dct_ed_crc_sel_i),
      .data    (mz_dct_ed_hb_data_i),
      .nbits   (mz_dct_ed_hb_nbits_i),
      .crc     (crc_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_end_q <= 1'b0;
    end else begin
      check_end_q <= mz_dct_ed_check_i && mz_dct_ed_hb_take_i && mz_dct_ed_hb_last_i;
    end
  end

  wire [23:0] crc_remainder = (mz_dct_ed_crc_sel_i == MZ_CRC_16) ? {8'd0, crc_value[15:0]} : crc_value;
  wire        crc_zero = (crc_remainder == 24'd0);
  wire        check_final = (iter_finished_q >= mz_dct_ed_cmd_max_iter_i);
  wire        check_restart = check_end_q && !mz_dct_ed_abort_i && !crc_zero && !check_final;
  wire        check_readout = check_end_q && !mz_dct_ed_abort_i && !check_restart;

  // RESULT COUNTERS
  wire [15:0] decided;
  wire        count_valid;

  mz_dec_count #(
      .SH_W       (SH_W),
      .COUNT_DELAY(COUNT_DELAY)
  ) u_count (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .mz_dec_count_clear_i         (mz_dct_ed_clear_i),
      .mz_dec_count_restart_i       (mz_dct_ed_restart_i),
      .mz_dec_count_zp_i            (mz_dct_ed_zp_i),
      .mz_dec_count_write_i         (mz_dct_ed_write_i),
      .mz_dec_count_iter_end_i      (mz_dct_ed_iter_end_i),
      .mz_dec_count_pass_i          (ed_pass_q),
      .mz_dec_count_kept_count_i    (mz_dct_ed_kept_count_i),
      .mz_dec_count_decide_count_i  (mz_dct_ed_decide_count_i),
      .mz_dec_count_reenable_count_i(mz_dct_ed_reenable_count_i),
      .mz_dec_count_app_writes_o    (mz_dct_ed_app_writes_o),
      .mz_dec_count_decided_sum_o   (mz_dct_ed_decided_sum_o),
      .mz_dec_count_decided_o       (decided),
      .mz_dec_count_count_valid_o   (count_valid),
      .mz_dec_count_busy_o          (mz_dct_ed_count_busy_o)
  );

  // OUTPUTS
  assign mz_dct_ed_eval_sweep_o = eval_sweep;
  assign mz_dct_ed_eval_iter_last_o = tag_iter_last_q[5];
  assign mz_dct_ed_read_idle_o = (tag_valid_q == 5'd0);
  assign mz_dct_ed_cont_o = cont_q;
  assign mz_dct_ed_passed_o = decide_passed;
  assign mz_dct_ed_decode_end_o = decode_end;
  assign mz_dct_ed_ed_check_o = ed_check;
  assign mz_dct_ed_end_limit_o = decide && ed_limit_hit && !decide_passed && !mz_dct_ed_abort_i;
  assign mz_dct_ed_end_crc_o = check_end_q && !mz_dct_ed_abort_i && !crc_zero;
  assign mz_dct_ed_iter_started_o = iter_started_q;
  assign mz_dct_ed_iter_finished_o = iter_finished_q;
  assign mz_dct_ed_check_end_o = check_end_q;
  assign mz_dct_ed_check_restart_o = check_restart;
  assign mz_dct_ed_check_readout_o = check_readout;
  assign mz_dct_ed_crc_zero_o = crc_zero;
  assign mz_dct_ed_crc_o = crc_remainder;
  assign mz_dct_ed_ed_on_o = ed_pass_q;
  assign mz_dct_ed_ed_thr_o = ed_thr_q;
  assign mz_dct_ed_ed_t0_o = cmd_t0_q;
  assign mz_dct_ed_ed_iter_o = ed_iter_q;
  assign mz_dct_ed_fallback_o = fallback_q;

endmodule
