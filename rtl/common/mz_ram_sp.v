// Single-port RAM wrapper with lane write enables.
module mz_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter LANES = 1,
    parameter ADDR_WIDTH = $clog2(DEPTH)  // derived, never overridden
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire [     LANES-1:0] we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  localparam LANE_WIDTH = WIDTH / LANES;

`ifdef MZ_ASAP7_MACROS
  localparam MACRO_MIN_BITS = 4096;  // from 4,096 bits up, so a 512 x 8 lane is one macro
  localparam USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  // Read-first: a write returns the old word of its address on rdata. rdata is defined only in the
  // cycle after an access, because the macros do not hold their output.
  // In the macro build the whole word is written whenever any lane enable is set, so the caller
  // must drive the held value of every unwritten lane on wdata.
  generate
    if (USE_MACROS) begin : g_macro
      mz_ram_sp_asap7 #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (|we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_array
      // The array has a word for every address, so that no read can pass its end.
      reg [WIDTH-1:0] mem[0:(1<<ADDR_WIDTH)-1];
      reg [WIDTH-1:0] rdata_q;
      genvar lane;

      // LANE WRITES
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (en && we[lane]) begin
            mem[addr][lane*LANE_WIDTH+:LANE_WIDTH] <= wdata[lane*LANE_WIDTH+:LANE_WIDTH];
          end
        end
      end

      // READ
      // An address above the last word reads word 0 instead.
      wire [ADDR_WIDTH-1:0] read_addr =
          ({1'b0, addr} < DEPTH[ADDR_WIDTH:0]) ? addr : {ADDR_WIDTH{1'b0}};

      always @(posedge clk) begin
        if (en) begin
          rdata_q <= mem[read_addr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
