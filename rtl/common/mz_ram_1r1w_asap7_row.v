// One row of fakeregfile macros of a single shape, side by side across the word.
module mz_ram_1r1w_asap7_row #(
    parameter SHAPE = 0,
    parameter COLS = 1,
    parameter TILE_ADDR_WIDTH = 7,
    parameter TILE_WIDTH = 64
) (
    input  wire                       clk,
    input  wire                       re,
    input  wire [TILE_ADDR_WIDTH-1:0] raddr,
    output wire [COLS*TILE_WIDTH-1:0] rdata,
    input  wire                       we,      // row selected for writing
    input  wire [COLS*TILE_WIDTH-1:0] bit_we,
    input  wire [TILE_ADDR_WIDTH-1:0] waddr,
    input  wire [COLS*TILE_WIDTH-1:0] wdata
);

  genvar col;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [TILE_WIDTH-1:0] tile_mask = bit_we[col*TILE_WIDTH+:TILE_WIDTH];
      wire [TILE_WIDTH-1:0] tile_wdata = wdata[col*TILE_WIDTH+:TILE_WIDTH];
      wire                  tile_we = we && |tile_mask;
      wire [TILE_WIDTH-1:0] tile_rdata;

      assign rdata[col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

      case (SHAPE)
        0: begin : g_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (re),
              .raddr_in (raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_we),
              .waddr_in (waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_mask)
          );
        end
        1: begin : g_macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (re),
              .raddr_in (raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_we),
              .waddr_in (waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_mask)
          );
        end
        default:
        begin : g_macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (re),
              .raddr_in (raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_we),
              .waddr_in (waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_mask)
          );
        end
      endcase
    end
  endgenerate

endmodule
