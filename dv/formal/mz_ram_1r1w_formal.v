// Proof model of the 1R1W RAM whose read data holds for one cycle only, as the macros do.
module mz_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter LANES = 1,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata,
    input  wire [     LANES-1:0] we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata
);

  localparam LANE_WIDTH = WIDTH / LANES;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  reg             read_q;
  (* anyseq *) reg [WIDTH-1:0] stale;  // any value outside the cycle after a read

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        if (we[lane]) begin
          mem[waddr][lane*LANE_WIDTH+:LANE_WIDTH] <= wdata[lane*LANE_WIDTH+:LANE_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    read_q <= re;
    if (re) begin
      rdata_q <= mem[raddr];
    end
  end

  assign rdata = read_q ? rdata_q : stale;

endmodule
