// One row of fakeram macros of a single shape, side by side across the word.
module mz_ram_sp_asap7_row #(
    parameter SHAPE = 0,
    parameter COLS = 1,
    parameter TILE_ADDR_WIDTH = 7,
    parameter TILE_WIDTH = 64
) (
    input  wire                       clk,
    input  wire                       ce,
    input  wire                       we,
    input  wire [TILE_ADDR_WIDTH-1:0] addr,
    input  wire [COLS*TILE_WIDTH-1:0] wdata,
    output wire [COLS*TILE_WIDTH-1:0] rdata
);

  genvar col;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [TILE_WIDTH-1:0] tile_wdata = wdata[col*TILE_WIDTH+:TILE_WIDTH];
      wire [TILE_WIDTH-1:0] tile_rdata;

      assign rdata[col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

      case (SHAPE)
        0: begin : g_macro
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        1: begin : g_macro
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        2: begin : g_macro
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        3: begin : g_macro
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        4: begin : g_macro
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        5: begin : g_macro
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        6: begin : g_macro
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        7: begin : g_macro
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        8: begin : g_macro
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        9: begin : g_macro
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        10: begin : g_macro
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        11: begin : g_macro
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        12: begin : g_macro
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        13: begin : g_macro
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        default:
        begin : g_macro
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      endcase
    end
  endgenerate

endmodule
