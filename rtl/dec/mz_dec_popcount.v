// Count of set bits over a wide vector in two pipeline stages.
module mz_dec_popcount #(
    parameter integer WIDTH = 384,
    parameter integer GROUP = 32,  // bits summed in the first stage
    parameter integer COUNT_W = $clog2(WIDTH + 1),  // derived, never overridden
    parameter integer GROUPS = (WIDTH + GROUP - 1) / GROUP,  // derived, never overridden
    parameter integer PART_W = $clog2(GROUP + 1)  // derived, never overridden
) (
    input  wire               clk,
    input  wire [  WIDTH-1:0] mz_dec_popcount_bits_i,
    output wire [COUNT_W-1:0] mz_dec_popcount_count_o  // two cycles after mz_dec_popcount_bits_i
);

  localparam integer PAD_W = GROUPS * GROUP;

  wire [PAD_W-1:0] padded;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign padded = {{(PAD_W - WIDTH) {1'b0}}, mz_dec_popcount_bits_i};
    end else begin : g_no_pad
      assign padded = mz_dec_popcount_bits_i;
    end
  endgenerate

  // GROUP SUMS
  reg [PART_W-1:0] part_q[0:GROUPS-1];

  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      integer b;
      reg [PART_W-1:0] sum;

      always @(*) begin
        sum = {PART_W{1'b0}};
        for (b = 0; b < GROUP; b = b + 1) begin
          sum = sum + {{(PART_W - 1) {1'b0}}, padded[group*GROUP+b]};
        end
      end

      always @(posedge clk) begin
        part_q[group] <= sum;
      end
    end
  endgenerate

  // TOTAL
  integer g;
  reg [COUNT_W-1:0] total;
  reg [COUNT_W-1:0] count_q;

  always @(*) begin
    total = {COUNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      total = total + {{(COUNT_W - PART_W) {1'b0}}, part_q[g]};
    end
  end

  always @(posedge clk) begin
    count_q <= total;
  end

  assign mz_dec_popcount_count_o = count_q;

endmodule
