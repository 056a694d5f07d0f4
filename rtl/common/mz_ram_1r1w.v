// One-read one-write RAM wrapper with lane write enables.
module mz_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter LANES = 1,
    parameter ADDR_WIDTH = $clog2(DEPTH)  // derived, never overridden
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

`ifdef MZ_ASAP7_MACROS
  localparam MACRO_MIN_BITS = 4096;  // from 4,096 bits up
  localparam USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  // A read of the address written in the same cycle returns the old word. rdata is defined only in
  // the cycle after a read, because the macros do not hold their output.
  // Lane enables are honoured in both builds because the register-file macro has a bit write mask.
  generate
    if (USE_MACROS) begin : g_macro
      wire [WIDTH-1:0] bit_we;
      genvar lane;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
        assign bit_we[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{we[lane]}};
      end

      mz_ram_1r1w_asap7 #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_tiles (
          .clk   (clk),
          .re    (re),
          .raddr (raddr),
          .rdata (rdata),
          .bit_we(bit_we),
          .waddr (waddr),
          .wdata (wdata)
      );
    end else begin : g_array
      // The array has a word for every address, so that no read can pass its end.
      reg [WIDTH-1:0] mem[0:(1<<ADDR_WIDTH)-1];
      reg [WIDTH-1:0] rdata_q;
      genvar lane;

      // LANE WRITES
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (we[lane]) begin
            mem[waddr][lane*LANE_WIDTH+:LANE_WIDTH] <= wdata[lane*LANE_WIDTH+:LANE_WIDTH];
          end
        end
      end

      // READ
      // An address above the last word reads word 0 instead.
      wire [ADDR_WIDTH-1:0] read_addr =
          ({1'b0, raddr} < DEPTH[ADDR_WIDTH:0]) ? raddr : {ADDR_WIDTH{1'b0}};

      always @(posedge clk) begin
        if (re) begin
          rdata_q <= mem[read_addr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
