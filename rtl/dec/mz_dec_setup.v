// Code-block setup of the decoder control and the APP load from the input buffer.
module mz_dec_setup #(
    parameter integer LANES  = 384,
    parameter integer APP_AW = 7,
    parameter integer SH_W   = $clog2(LANES + 1)  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // command
    input wire       mz_dec_setup_cmd_bg_i,
    input wire [8:0] mz_dec_setup_cmd_zc_i,
    input wire [6:0] mz_dec_setup_cmd_cover_i,

    // control
    input wire mz_dec_setup_setup_i,  // takes the configuration from the command
    input wire mz_dec_setup_clear_i,  // rewinds the load
    input wire mz_dec_setup_load_i,   // load state

    // configuration
    output wire [SH_W-1:0] mz_dec_setup_cfg_zp_o,
    output wire [     1:0] mz_dec_setup_cfg_log2p_o,
    output wire [     2:0] mz_dec_setup_cfg_set_o,
    output wire [     5:0] mz_dec_setup_cfg_layers_o,

    // input buffer and APP load
    output wire              mz_dec_setup_ib_rd_en_o,
    output wire [       8:0] mz_dec_setup_ib_rd_addr_o,
    output wire              mz_dec_setup_ld_capture_o,
    output wire              mz_dec_setup_ld_en_o,
    output wire [APP_AW-1:0] mz_dec_setup_ld_next_addr_o,  // address of the next cycle's load
    output wire              mz_dec_setup_ld_zero_o,
    output wire              mz_dec_setup_load_done_o
);

  localparam [9:0] ONE_PASS_MAX = LANES[9:0];
  localparam [9:0] TWO_PASS_MAX = 10'd2 * LANES[9:0];
  localparam [6:0] BG1_KB = 7'd22;
  localparam [6:0] BG2_KB = 7'd10;
  localparam [6:0] BG1_ROWS = 7'd46;
  localparam [6:0] BG2_ROWS = 7'd42;

  // SETUP
  // The lifting-size set is the odd factor a of Zc = a 2^j, and set = (a - 1) / 2.
  reg  [ 3:0] zc_zeros;

  always @(*) begin
    casez (mz_dec_setup_cmd_zc_i)
      9'b????????1: zc_zeros = 4'd0;
      9'b???????10: zc_zeros = 4'd1;
      9'b??????100: zc_zeros = 4'd2;
      9'b?????1000: zc_zeros = 4'd3;
      9'b????10000: zc_zeros = 4'd4;
      9'b???100000: zc_zeros = 4'd5;
      9'b??1000000: zc_zeros = 4'd6;
      9'b?10000000: zc_zeros = 4'd7;
      default: zc_zeros = 4'd8;
    endcase
  end

  // A shift and not a part-select, because a select past the end of Zc would read x.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] zc_odd = mz_dec_setup_cmd_zc_i >> zc_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] setup_set = zc_odd[3:1];

  wire [1:0] setup_log2p = ({1'b0, mz_dec_setup_cmd_zc_i} <= ONE_PASS_MAX) ? 2'd0 : ({1'b0, mz_dec_setup_cmd_zc_i} <= TWO_PASS_MAX) ? 2'd1 : 2'd2;
  // Zc / P is at most LANES, so the top bits are zero below 384 lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] setup_zp = mz_dec_setup_cmd_zc_i >> setup_log2p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] setup_kb = mz_dec_setup_cmd_bg_i ? BG2_KB : BG1_KB;
  wire [6:0] setup_ext_max = mz_dec_setup_cmd_bg_i ? (BG2_ROWS - 7'd4) : (BG1_ROWS - 7'd4);
  wire [6:0] setup_core = setup_kb + 7'd4;
  wire [6:0] setup_ext = (mz_dec_setup_cmd_cover_i > setup_core) ? mz_dec_setup_cmd_cover_i - setup_core : 7'd0;
  wire [6:0] setup_layers = 7'd4 + ((setup_ext > setup_ext_max) ? setup_ext_max : setup_ext);
  wire [8:0] setup_load = {2'd0, setup_kb + setup_layers} << setup_log2p;

  reg [SH_W-1:0] cfg_zp_q;
  reg [1:0] cfg_log2p_q;
  reg [2:0] cfg_set_q;
  reg [5:0] cfg_layers_q;
  reg [8:0] cfg_load_q;
  reg [8:0] cfg_punct_q;  // words of the two punctured columns

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_zp_q     <= {SH_W{1'b0}};
      cfg_log2p_q  <= 2'd0;
      cfg_set_q    <= 3'd0;
      cfg_layers_q <= 6'd0;
      cfg_load_q   <= 9'd0;
      cfg_punct_q  <= 9'd0;
    end else if (mz_dec_setup_setup_i) begin
      cfg_zp_q     <= setup_zp[SH_W-1:0];
      cfg_log2p_q  <= setup_log2p;
      cfg_set_q    <= setup_set;
      cfg_layers_q <= setup_layers[5:0];
      cfg_load_q   <= setup_load;
      cfg_punct_q  <= 9'd2 << setup_log2p;
    end
  end

  // APP LOAD
  reg [8:0] load_next_q;
  reg [3:1] load_valid_q;
  reg [3:1] load_zero_q;
  reg [APP_AW-1:0] load_addr_q[1:3];

  wire load_issue = mz_dec_setup_load_i && (load_next_q < cfg_load_q);
  wire load_zero = (load_next_q < cfg_punct_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_next_q  <= 9'd0;
      load_valid_q <= 3'd0;
      load_zero_q  <= 3'd0;
    end else begin
      if (mz_dec_setup_clear_i) begin
        load_next_q <= 9'd0;
      end else if (load_issue) begin
        load_next_q <= load_next_q + 9'd1;
      end
      load_valid_q <= {load_valid_q[2:1], load_issue};
      load_zero_q  <= {load_zero_q[2:1], load_zero};
    end
  end

  always @(posedge clk) begin
    load_addr_q[1] <= load_next_q[APP_AW-1:0];
    load_addr_q[2] <= load_addr_q[1];
    load_addr_q[3] <= load_addr_q[2];
  end

  assign mz_dec_setup_cfg_zp_o = cfg_zp_q;
  assign mz_dec_setup_cfg_log2p_o = cfg_log2p_q;
  assign mz_dec_setup_cfg_set_o = cfg_set_q;
  assign mz_dec_setup_cfg_layers_o = cfg_layers_q;
  assign mz_dec_setup_ib_rd_en_o = load_issue && !load_zero;
  assign mz_dec_setup_ib_rd_addr_o = load_next_q;
  assign mz_dec_setup_ld_capture_o = load_valid_q[2] && !load_zero_q[2];
  assign mz_dec_setup_ld_en_o = load_valid_q[3];
  assign mz_dec_setup_ld_next_addr_o = load_addr_q[2];
  assign mz_dec_setup_ld_zero_o = load_zero_q[3];
  assign mz_dec_setup_load_done_o = load_valid_q[3] && ({{(9 - APP_AW) {1'b0}}, load_addr_q[3]} == cfg_load_q - 9'd1);

endmodule
