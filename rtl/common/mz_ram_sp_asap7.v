// Single-port RAM tiled from the ASAP7 fakeram macros in depth and width.
module mz_ram_sp_asap7 #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)  // derived, never overridden
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // MACRO SHAPES
  localparam SHAPES = 15;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 128;  // fakeram7_128x64
        1: shape_depth = 2048;  // fakeram7_2048x39
        2: shape_depth = 256;  // fakeram7_256x256
        3: shape_depth = 256;  // fakeram7_256x32
        4: shape_depth = 256;  // fakeram7_256x34
        5: shape_depth = 64;  // fakeram7_64x21
        6: shape_depth = 64;  // fakeram7_64x25
        7: shape_depth = 64;  // fakeram7_64x256
        8: shape_depth = 64;  // fakeram7_64x28
        9: shape_depth = 256;  // fakeram_256x128
        10: shape_depth = 256;  // fakeram_256x64
        11: shape_depth = 32;  // fakeram_32x46
        12: shape_depth = 512;  // fakeram_512x8
        13: shape_depth = 64;  // fakeram_64x20
        default: shape_depth = 64;  // fakeram_64x22
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        1: shape_width = 39;
        2: shape_width = 256;
        3: shape_width = 32;
        4: shape_width = 34;
        5: shape_width = 21;
        6: shape_width = 25;
        7: shape_width = 256;
        8: shape_width = 28;
        9: shape_width = 128;
        10: shape_width = 64;
        11: shape_width = 46;
        12: shape_width = 8;
        13: shape_width = 20;
        default: shape_width = 22;
      endcase
    end
  endfunction

  // Liberty cell area in units of 0.1 um2
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 3440;
        1: shape_area = 33539;
        2: shape_area = 27519;
        3: shape_area = 3440;
        4: shape_area = 3655;
        5: shape_area = 564;
        6: shape_area = 672;
        7: shape_area = 15174;
        8: shape_area = 752;
        9: shape_area = 13759;
        10: shape_area = 6880;
        11: shape_area = 618;
        12: shape_area = 1720;
        13: shape_area = 537;
        default: shape_area = 591;
      endcase
    end
  endfunction

  // Fewest macros first, then least area, then fewest wasted bits. A floorplan places every macro
  // by hand, so a few large macros beat many small ones even where they leave bits unused.
  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    integer tiles;
    integer area;
    integer waste;
    integer best_tiles;
    integer best_area;
    integer best_waste;
    begin
      best_shape = 0;
      best_tiles = -1;
      best_area  = 0;
      best_waste = 0;
      for (shape = 0; shape < SHAPES; shape = shape + 1) begin
        tiles = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
            ((width + shape_width(shape) - 1) / shape_width(shape));
        area = tiles * shape_area(shape);
        waste = tiles * shape_depth(shape) * shape_width(shape) - depth * width;
        if (best_tiles < 0 || tiles < best_tiles ||
            (tiles == best_tiles && (area < best_area ||
            (area == best_area && waste < best_waste)))) begin
          best_shape = shape;
          best_tiles = tiles;
          best_area  = area;
          best_waste = waste;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(DEPTH, WIDTH);
  localparam TILE_DEPTH = shape_depth(SHAPE);
  localparam TILE_WIDTH = shape_width(SHAPE);
  localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_WIDTH = COLS * TILE_WIDTH;

  // ADDRESS SPLIT
  wire [TILE_ADDR_WIDTH-1:0] tile_addr;
  wire [      PAD_WIDTH-1:0] wdata_pad;

  assign wdata_pad[WIDTH-1:0] = wdata;

  generate
    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
    end

    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_rows
      localparam ROW_WIDTH = ADDR_WIDTH - TILE_ADDR_WIDTH;
      wire [ROW_WIDTH-1:0] row = addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      reg [ROW_WIDTH-1:0] read_row_q;
      // unused rows read as zero so that the row select covers every value
      wire [PAD_WIDTH-1:0] row_rdata[0:(1 << ROW_WIDTH)-1];
      genvar index;

      assign tile_addr = addr[TILE_ADDR_WIDTH-1:0];

      always @(posedge clk) begin
        if (en) begin
          read_row_q <= row;
        end
      end

      // TILES
      for (index = 0; index < ROWS; index = index + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_INDEX = index;

        mz_ram_sp_asap7_row #(
            .SHAPE          (SHAPE),
            .COLS           (COLS),
            .TILE_ADDR_WIDTH(TILE_ADDR_WIDTH),
            .TILE_WIDTH     (TILE_WIDTH)
        ) u_row (
            .clk  (clk),
            .ce   (en && row == ROW_INDEX),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_pad),
            .rdata(row_rdata[index])
        );
      end

      for (index = ROWS; index < (1 << ROW_WIDTH); index = index + 1) begin : g_unused_row
        assign row_rdata[index] = {PAD_WIDTH{1'b0}};
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      wire [PAD_WIDTH-1:0] row_rdata;

      if (ADDR_WIDTH < TILE_ADDR_WIDTH) begin : g_extend
        assign tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_direct
        assign tile_addr = addr;
      end

      mz_ram_sp_asap7_row #(
          .SHAPE          (SHAPE),
          .COLS           (COLS),
          .TILE_ADDR_WIDTH(TILE_ADDR_WIDTH),
          .TILE_WIDTH     (TILE_WIDTH)
      ) u_row (
          .clk  (clk),
          .ce   (en),
          .we   (we),
          .addr (tile_addr),
          .wdata(wdata_pad),
          .rdata(row_rdata)
      );

      assign rdata = row_rdata[WIDTH-1:0];
    end
  endgenerate

endmodule
