// One-read one-write RAM tiled from the ASAP7 fakeregfile macros in depth and width.
module mz_ram_1r1w_asap7 #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)  // derived, never overridden
) (
    input  wire                  clk,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata,
    input  wire [     WIDTH-1:0] bit_we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata
);

  // MACRO SHAPES
  localparam SHAPES = 3;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 128;  // fakeregfile_128x64
        1: shape_depth = 32;  // fakeregfile_32x46
        default: shape_depth = 64;  // fakeregfile_64x64
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        1: shape_width = 46;
        default: shape_width = 64;
      endcase
    end
  endfunction

  // Liberty cell area in units of 0.1 um2
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 2752;
        1: shape_area = 824;
        default: shape_area = 2293;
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
  wire [TILE_ADDR_WIDTH-1:0] tile_raddr;
  wire [TILE_ADDR_WIDTH-1:0] tile_waddr;
  wire [      PAD_WIDTH-1:0] wdata_pad;
  wire [      PAD_WIDTH-1:0] bit_we_pad;

  assign wdata_pad[WIDTH-1:0]  = wdata;
  assign bit_we_pad[WIDTH-1:0] = bit_we;

  generate
    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad[PAD_WIDTH-1:WIDTH]  = {(PAD_WIDTH - WIDTH) {1'b0}};
      assign bit_we_pad[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
    end

    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_rows
      localparam ROW_WIDTH = ADDR_WIDTH - TILE_ADDR_WIDTH;
      wire [ROW_WIDTH-1:0] read_row = raddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      wire [ROW_WIDTH-1:0] write_row = waddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      reg [ROW_WIDTH-1:0] read_row_q;
      // unused rows read as zero so that the row select covers every value
      wire [PAD_WIDTH-1:0] row_rdata[0:(1 << ROW_WIDTH)-1];
      genvar index;

      assign tile_raddr = raddr[TILE_ADDR_WIDTH-1:0];
      assign tile_waddr = waddr[TILE_ADDR_WIDTH-1:0];

      always @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      // TILES
      for (index = 0; index < ROWS; index = index + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_INDEX = index;

        mz_ram_1r1w_asap7_row #(
            .SHAPE          (SHAPE),
            .COLS           (COLS),
            .TILE_ADDR_WIDTH(TILE_ADDR_WIDTH),
            .TILE_WIDTH     (TILE_WIDTH)
        ) u_row (
            .clk   (clk),
            .re    (re && read_row == ROW_INDEX),
            .raddr (tile_raddr),
            .rdata (row_rdata[index]),
            .we    (write_row == ROW_INDEX),
            .bit_we(bit_we_pad),
            .waddr (tile_waddr),
            .wdata (wdata_pad)
        );
      end

      for (index = ROWS; index < (1 << ROW_WIDTH); index = index + 1) begin : g_unused_row
        assign row_rdata[index] = {PAD_WIDTH{1'b0}};
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      wire [PAD_WIDTH-1:0] row_rdata;

      if (ADDR_WIDTH < TILE_ADDR_WIDTH) begin : g_extend
        assign tile_raddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
        assign tile_waddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
      end else begin : g_direct
        assign tile_raddr = raddr;
        assign tile_waddr = waddr;
      end

      mz_ram_1r1w_asap7_row #(
          .SHAPE          (SHAPE),
          .COLS           (COLS),
          .TILE_ADDR_WIDTH(TILE_ADDR_WIDTH),
          .TILE_WIDTH     (TILE_WIDTH)
      ) u_row (
          .clk   (clk),
          .re    (re),
          .raddr (tile_raddr),
          .rdata (row_rdata),
          .we    (1'b1),
          .bit_we(bit_we_pad),
          .waddr (tile_waddr),
          .wdata (wdata_pad)
      );

      assign rdata = row_rdata[WIDTH-1:0];
    end
  endgenerate

endmodule
