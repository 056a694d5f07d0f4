// Result counters of a decode: APP lane writes, decided bits and their sum over iterations.
module mz_dec_count #(
    parameter integer SH_W = 9,
    parameter integer COUNT_DELAY = 2  // write issue to its lane counts from the datapath
) (
    input wire clk,
    input wire rst_n,

    // decode events
    input wire            mz_dec_count_clear_i,     // new code block
    input wire            mz_dec_count_restart_i,   // reload after a CRC mismatch
    input wire [SH_W-1:0] mz_dec_count_zp_i,
    input wire            mz_dec_count_write_i,
    input wire            mz_dec_count_iter_end_i,
    input wire            mz_dec_count_pass_i,      // early-decision pass

    // lane counts of a write, COUNT_DELAY cycles after it
    input wire [SH_W-1:0] mz_dec_count_kept_count_i,     // lanes left unwritten
    input wire [SH_W-1:0] mz_dec_count_decide_count_i,
    input wire [SH_W-1:0] mz_dec_count_reenable_count_i,

    // results
    output wire [31:0] mz_dec_count_app_writes_o,
    output wire [31:0] mz_dec_count_decided_sum_o,
    output wire [15:0] mz_dec_count_decided_o,
    output wire        mz_dec_count_count_valid_o,
    output wire        mz_dec_count_busy_o
);

  integer i;

  // WRITE TAGS
  reg [COUNT_DELAY:1] valid_q;
  reg [COUNT_DELAY:1] end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {COUNT_DELAY{1'b0}};
      end_q   <= {COUNT_DELAY{1'b0}};
    end else begin
      valid_q[1] <= mz_dec_count_write_i;
      end_q[1]   <= mz_dec_count_iter_end_i && mz_dec_count_pass_i;
      for (i = 2; i <= COUNT_DELAY; i = i + 1) begin
        valid_q[i] <= valid_q[i-1];
        end_q[i]   <= end_q[i-1];
      end
    end
  end

  wire count_valid = valid_q[COUNT_DELAY];
  wire count_end = end_q[COUNT_DELAY];

  // TOTALS
  // The kept lanes that a write leaves unwritten are not APP writes. The decided total after the
  // last write of an iteration of the early-decision pass goes into the sum. A fallback at the limit
  // keeps the decided bits until their first writes, and a restart clears them.
  reg [31:0] app_writes_q;
  reg [15:0] decided_q;
  reg [31:0] decided_sum_q;

  wire [15:0] decided_next = decided_q + {{(16 - SH_W) {1'b0}}, mz_dec_count_decide_count_i} -
      {{(16 - SH_W) {1'b0}}, mz_dec_count_reenable_count_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_writes_q  <= 32'd0;
      decided_q     <= 16'd0;
      decided_sum_q <= 32'd0;
    end else if (mz_dec_count_clear_i) begin
      app_writes_q  <= 32'd0;
      decided_q     <= 16'd0;
      decided_sum_q <= 32'd0;
    end else begin
      if (count_valid) begin
        app_writes_q <= app_writes_q + {{(32 - SH_W) {1'b0}}, mz_dec_count_zp_i - mz_dec_count_kept_count_i};
        decided_q    <= decided_next;
      end
      if (count_valid && count_end) begin
        decided_sum_q <= decided_sum_q + {16'd0, decided_next};
      end
      if (mz_dec_count_restart_i) begin
        decided_q <= 16'd0;
      end
    end
  end

  assign mz_dec_count_app_writes_o = app_writes_q;
  assign mz_dec_count_decided_sum_o = decided_sum_q;
  assign mz_dec_count_decided_o = decided_q;
  assign mz_dec_count_count_valid_o = count_valid;
  assign mz_dec_count_busy_o = (valid_q != {COUNT_DELAY{1'b0}});

endmodule
