// Edge sequence of a decode, syndrome sweep or hard-bit readout, queued ahead of the read issue.
module mz_dec_edgegen #(
    parameter integer LANES = 384,
    parameter integer MAXP = 384 / LANES,  // derived, never overridden
    parameter integer APP_AW = $clog2(68 * MAXP),  // derived, never overridden
    parameter integer CM_AW = $clog2(46 * MAXP),  // derived, never overridden
    parameter integer SH_W = $clog2(LANES + 1)  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    // configuration, stable while running
    input wire            mz_dec_edgegen_cfg_bg_i,
    input wire [     2:0] mz_dec_edgegen_cfg_set_i,
    input wire [     8:0] mz_dec_edgegen_cfg_zc_i,
    input wire [SH_W-1:0] mz_dec_edgegen_cfg_zp_i,
    input wire [     1:0] mz_dec_edgegen_cfg_log2p_i,
    input wire [     5:0] mz_dec_edgegen_cfg_layers_i,
    input wire [    15:0] mz_dec_edgegen_cfg_kp_i,
    input wire [    15:0] mz_dec_edgegen_cfg_ncb_i,

    // control
    input wire       mz_dec_edgegen_start_i,  // drops the queue and starts a new sequence
    input wire [1:0] mz_dec_edgegen_mode_i,
    input wire [7:0] mz_dec_edgegen_iters_i,
    input wire       mz_dec_edgegen_soft_i,  // the readout goes on over the circular buffer
    input wire       mz_dec_edgegen_flush_i,
    input wire       mz_dec_edgegen_pop_i,

    // queue head
    output wire              mz_dec_edgegen_head_valid_o,
    output wire [APP_AW-1:0] mz_dec_edgegen_head_addr_o,
    output wire [  SH_W-1:0] mz_dec_edgegen_head_rot_o,
    output wire [       4:0] mz_dec_edgegen_head_slot_o,        // in-row edge read
    output wire [       4:0] mz_dec_edgegen_head_pos_o,         // read position in the sub-layer
    output wire [       4:0] mz_dec_edgegen_head_wslot_o,       // in-row edge written at that position
    output wire [       4:0] mz_dec_edgegen_head_deg_o,
    output wire [       1:0] mz_dec_edgegen_head_bank_o,
    output wire [ CM_AW-1:0] mz_dec_edgegen_head_cm_addr_o,
    output wire [       1:0] mz_dec_edgegen_head_word_o,
    output wire              mz_dec_edgegen_head_first_o,
    output wire              mz_dec_edgegen_head_last_o,
    output wire              mz_dec_edgegen_head_layer_first_o,
    output wire              mz_dec_edgegen_head_iter_first_o,
    output wire              mz_dec_edgegen_head_iter_last_o,
    output wire              mz_dec_edgegen_head_ipar_o,
    output wire              mz_dec_edgegen_head_soft_o,

    // entry behind the head
    output wire              mz_dec_edgegen_next_valid_o,
    output wire [APP_AW-1:0] mz_dec_edgegen_next_addr_o
);

  // The shared definitions are included whole and only some are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mz_bg_table.vh"

  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_READOUT = 2'd2;

  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer COUNT_W = 4;
  localparam integer COL_W = 7;
  localparam integer V_W = 9;
  localparam integer MOD_W = 17;  // Zc << 7 fits
  localparam integer Q_BANKS = MZ_DEC_Q_BANKS;
  localparam [COUNT_W:0] DEPTH_LIMIT = DEPTH[COUNT_W:0];
  localparam [1:0] BANK_LAST = Q_BANKS[1:0] - 2'd1;

  // ENTRY FIELDS
  localparam integer F_IPAR = 0;
  localparam integer F_ITER_LAST = 1;
  localparam integer F_ITER_FIRST = 2;
  localparam integer F_LAYER_FIRST = 3;
  localparam integer F_LAST = 4;
  localparam integer F_FIRST = 5;
  localparam integer F_WORD = 6;  // 2 bits
  localparam integer F_BANK = 8;  // 2 bits
  localparam integer F_DEG = 10;  // 5 bits
  localparam integer F_SLOT = 15;  // 5 bits
  localparam integer F_POS = 20;  // 5 bits
  localparam integer F_WSLOT = 25;  // 5 bits
  localparam integer F_CM = 30;  // CM_AW bits
  localparam integer F_SOFT = F_CM + CM_AW;
  localparam integer F_ROT = F_SOFT + 1;  // SH_W bits
  localparam integer F_ADDR = F_ROT + SH_W;  // APP_AW bits
  localparam integer ENTRY_W = F_ADDR + APP_AW;
  localparam integer TAG_W = F_ROT;  // fields carried unchanged through the pipeline

  // SEQUENCE STATE
  reg                run_q;
  reg  [        1:0] mode_q;
  reg  [        7:0] iters_q;
  reg  [        7:0] iter_q;
  reg  [        5:0] layer_q;
  reg  [        1:0] pass_q;
  reg  [        4:0] pos_q;
  reg  [        4:0] deg_q;
  reg  [        8:0] base_q;
  reg  [        1:0] bank_q;
  reg                ipar_q;
  reg  [  COL_W-1:0] col_q;
  reg  [       15:0] remain_q;
  reg                soft_wanted_q;
  reg                soft_q;

  reg  [COUNT_W-1:0] count_q;
  reg                g1_valid_q;
  reg                g2_valid_q;
  reg                g3_valid_q;
  reg                g4_valid_q;
  reg                g5_valid_q;

  wire [        1:0] pass_max = (mz_dec_edgegen_cfg_log2p_i == 2'd0) ? 2'd0 : (mz_dec_edgegen_cfg_log2p_i == 2'd1) ? 2'd1 : 2'd3;
  wire [  COUNT_W:0] booked = count_q + g1_valid_q + g2_valid_q + g3_valid_q + g4_valid_q + g5_valid_q;
  wire               advance = run_q && (booked < DEPTH_LIMIT);
  wire               readout = (mode_q == MODE_READOUT);

  // PADDED TABLES
  // The tables are padded to every index that the layer, row and edge counters can form.
  localparam integer ROW_ENTRIES = 64;
  localparam integer EDGE_ENTRIES = 512;
  localparam integer SHIFT_ENTRIES = EDGE_ENTRIES * 8;
  localparam [ROW_ENTRIES*6-1:0] BG1_LAYER_ROW = {
    {(ROW_ENTRIES - MZ_BG1_ROWS) {6'd0}}, MZ_BG1_LAYER_ROW
  };
  localparam [ROW_ENTRIES*6-1:0] BG2_LAYER_ROW = {
    {(ROW_ENTRIES - MZ_BG2_ROWS) {6'd0}}, MZ_BG2_LAYER_ROW
  };
  localparam [ROW_ENTRIES*9-1:0] BG1_ROW_START = {
    {(ROW_ENTRIES - MZ_BG1_ROWS) {9'd0}}, MZ_BG1_ROW_START
  };
  localparam [ROW_ENTRIES*9-1:0] BG2_ROW_START = {
    {(ROW_ENTRIES - MZ_BG2_ROWS) {9'd0}}, MZ_BG2_ROW_START
  };
  localparam [ROW_ENTRIES*5-1:0] BG1_ROW_DEG = {
    {(ROW_ENTRIES - MZ_BG1_ROWS) {5'd0}}, MZ_BG1_ROW_DEG
  };
  localparam [ROW_ENTRIES*5-1:0] BG2_ROW_DEG = {
    {(ROW_ENTRIES - MZ_BG2_ROWS) {5'd0}}, MZ_BG2_ROW_DEG
  };
  localparam [EDGE_ENTRIES*5-1:0] BG1_RD_ORDER = {
    {(EDGE_ENTRIES - MZ_BG1_EDGES) {5'd0}}, MZ_BG1_RD_ORDER
  };
  localparam [EDGE_ENTRIES*5-1:0] BG2_RD_ORDER = {
    {(EDGE_ENTRIES - MZ_BG2_EDGES) {5'd0}}, MZ_BG2_RD_ORDER
  };
  localparam [EDGE_ENTRIES*5-1:0] BG1_WR_ORDER = {
    {(EDGE_ENTRIES - MZ_BG1_EDGES) {5'd0}}, MZ_BG1_WR_ORDER
  };
  localparam [EDGE_ENTRIES*5-1:0] BG2_WR_ORDER = {
    {(EDGE_ENTRIES - MZ_BG2_EDGES) {5'd0}}, MZ_BG2_WR_ORDER
  };
  localparam [EDGE_ENTRIES*7-1:0] BG1_EDGE_COL = {
    {(EDGE_ENTRIES - MZ_BG1_EDGES) {7'd0}}, MZ_BG1_EDGE_COL
  };
  localparam [EDGE_ENTRIES*7-1:0] BG2_EDGE_COL = {
    {(EDGE_ENTRIES - MZ_BG2_EDGES) {7'd0}}, MZ_BG2_EDGE_COL
  };
  localparam [SHIFT_ENTRIES*9-1:0] BG1_EDGE_SHIFT = {
    {(SHIFT_ENTRIES - MZ_BG1_EDGES * 8) {9'd0}}, MZ_BG1_EDGE_SHIFT
  };
  localparam [SHIFT_ENTRIES*9-1:0] BG2_EDGE_SHIFT = {
    {(SHIFT_ENTRIES - MZ_BG2_EDGES * 8) {9'd0}}, MZ_BG2_EDGE_SHIFT
  };

  // LAYER TABLE
  wire [        5:0] layer_last = mz_dec_edgegen_cfg_layers_i - 6'd1;
  wire [        5:0] layer_next = (mz_dec_edgegen_start_i || layer_q == layer_last) ? 6'd0 : layer_q + 6'd1;
  wire [        5:0] row_next = mz_dec_edgegen_cfg_bg_i ? BG2_LAYER_ROW[layer_next*6+:6] : BG1_LAYER_ROW[layer_next*6+:6];
  wire [        8:0] base_next = mz_dec_edgegen_cfg_bg_i ? BG2_ROW_START[row_next*9+:9] : BG1_ROW_START[row_next*9+:9];
  wire [        4:0] deg_next = mz_dec_edgegen_cfg_bg_i ? BG2_ROW_DEG[row_next*5+:5] : BG1_ROW_DEG[row_next*5+:5];

  // ITEM AT THE COUNTERS
  wire               sub_last = (pos_q == deg_q - 5'd1);
  wire               pass_end = (pass_q == pass_max);
  wire               layer_end = (layer_q == layer_last);
  wire               item_first = readout ? (pass_q == 2'd0) : (pos_q == 5'd0);
  wire               item_last = readout ? pass_end : sub_last;
  wire               item_layer_first = (pos_q == 5'd0) && (pass_q == 2'd0);
  wire               item_iter_first = item_layer_first && (layer_q == 6'd0);
  wire               item_iter_last = sub_last && pass_end && layer_end;
  wire [  CM_AW-1:0] item_cm_addr = ({{(CM_AW - 6) {1'b0}}, layer_q} << mz_dec_edgegen_cfg_log2p_i) | {{(CM_AW - 2) {1'b0}}, pass_q};
  wire [        8:0] order_index = base_q + {4'd0, pos_q};

  // ORDER TABLE
  wire [        4:0] order_read = mz_dec_edgegen_cfg_bg_i ? BG2_RD_ORDER[order_index*5+:5] : BG1_RD_ORDER[order_index*5+:5];
  wire [        4:0] order_write = mz_dec_edgegen_cfg_bg_i ? BG2_WR_ORDER[order_index*5+:5] : BG1_WR_ORDER[order_index*5+:5];

  wire [  TAG_W-1:0] item_tag;
  assign item_tag[F_IPAR] = ipar_q;
  assign item_tag[F_ITER_LAST] = item_iter_last && !readout;
  assign item_tag[F_ITER_FIRST] = item_iter_first && !readout;
  assign item_tag[F_LAYER_FIRST] = item_layer_first && !readout;
  assign item_tag[F_LAST] = item_last;
  assign item_tag[F_FIRST] = item_first;
  assign item_tag[F_WORD+:2] = pass_q;
  assign item_tag[F_BANK+:2] = bank_q;
  assign item_tag[F_DEG+:5] = deg_q;
  assign item_tag[F_SLOT+:5] = order_read;
  assign item_tag[F_POS+:5] = pos_q;
  assign item_tag[F_WSLOT+:5] = order_write;
  assign item_tag[F_CM+:CM_AW] = item_cm_addr;
  assign item_tag[F_SOFT] = soft_q;

  // SEQUENCE COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      mode_q   <= MODE_DECODE;
      iters_q  <= 8'd0;
      iter_q   <= 8'd0;
      layer_q  <= 6'd0;
      pass_q   <= 2'd0;
      pos_q    <= 5'd0;
      deg_q    <= 5'd0;
      base_q   <= 9'd0;
      bank_q   <= 2'd0;
      ipar_q   <= 1'b0;
      col_q    <= {COL_W{1'b0}};
      remain_q <= 16'd0;
      soft_wanted_q <= 1'b0;
      soft_q <= 1'b0;
    end else if (mz_dec_edgegen_start_i) begin
      run_q    <= 1'b1;
      mode_q   <= mz_dec_edgegen_mode_i;
      iters_q  <= mz_dec_edgegen_iters_i;
      iter_q   <= 8'd0;
      layer_q  <= 6'd0;
      pass_q   <= 2'd0;
      pos_q    <= 5'd0;
      deg_q    <= deg_next;
      base_q   <= base_next;
      bank_q   <= 2'd0;
      ipar_q   <= 1'b0;
      col_q    <= {COL_W{1'b0}};
      remain_q <= mz_dec_edgegen_cfg_kp_i;
      soft_wanted_q <= mz_dec_edgegen_soft_i && (mz_dec_edgegen_mode_i == MODE_READOUT);
      soft_q <= 1'b0;
    end else if (mz_dec_edgegen_flush_i) begin
      run_q <= 1'b0;
    end else if (advance && readout) begin
      if (pass_end) begin
        pass_q   <= 2'd0;
        col_q    <= col_q + 1'b1;
        remain_q <= remain_q - {7'd0, mz_dec_edgegen_cfg_zc_i};
        // The soft readout follows the hard bits from column 2, code bit k = 0.
        if (remain_q <= {7'd0, mz_dec_edgegen_cfg_zc_i} && soft_wanted_q && !soft_q) begin
          soft_q   <= 1'b1;
          col_q    <= 7'd2;
          remain_q <= mz_dec_edgegen_cfg_ncb_i;
        end else if (remain_q <= {7'd0, mz_dec_edgegen_cfg_zc_i}) begin
          run_q <= 1'b0;
        end
      end else begin
        pass_q <= pass_q + 2'd1;
      end
    end else if (advance) begin
      if (sub_last) begin
        pos_q  <= 5'd0;
        bank_q <= (bank_q == BANK_LAST) ? 2'd0 : bank_q + 2'd1;
        if (pass_end) begin
          pass_q  <= 2'd0;
          layer_q <= layer_next;
          base_q  <= base_next;
          deg_q   <= deg_next;
          if (layer_end) begin
            ipar_q <= ~ipar_q;
            iter_q <= iter_q + 8'd1;
            if (iter_q + 8'd1 >= iters_q) begin
              run_q <= 1'b0;
            end
          end
        end else begin
          pass_q <= pass_q + 2'd1;
        end
      end else begin
        pos_q <= pos_q + 5'd1;
      end
    end
  end

  // LOOKUP AND SHIFT REDUCTION PIPELINE
  // V mod Zc is reduced by a conditional subtract of Zc << k for k = 7 down to 0, three steps a stage.
  function [V_W-1:0] reduce;
    input [V_W-1:0] value;
    input [8:0] zc;
    input integer high;
    input integer low;
    reg [MOD_W-1:0] step;
    reg [V_W:0] diff;
    integer k;
    begin
      reduce = value;
      for (k = high; k >= low; k = k - 1) begin
        step = {{(MOD_W - 9) {1'b0}}, zc} << k;
        diff = {1'b0, reduce} - {1'b0, step[V_W-1:0]};
        if (step[MOD_W-1:V_W] == {(MOD_W - V_W) {1'b0}} && !diff[V_W]) begin
          reduce = diff[V_W-1:0];
        end
      end
    end
  endfunction

  // The edge read at a position comes from the order table into g1, so the edge table lookup of g2
  // starts at a flop.
  reg [COL_W-1:0] g1_col_q;
  reg [      8:0] g1_base_q;
  reg [TAG_W-1:0] g1_tag_q;
  reg [COL_W-1:0] g2_col_q;
  reg [  V_W-1:0] g2_shift_q;
  reg [TAG_W-1:0] g2_tag_q;
  reg [COL_W-1:0] g3_col_q;
  reg [  V_W-1:0] g3_shift_q;
  reg [TAG_W-1:0] g3_tag_q;
  reg [COL_W-1:0] g4_col_q;
  reg [  V_W-1:0] g4_shift_q;
  reg [TAG_W-1:0] g4_tag_q;
  reg [COL_W-1:0] g5_col_q;
  reg [  V_W-1:0] g5_shift_q;
  reg [TAG_W-1:0] g5_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g3_valid_q <= 1'b0;
      g4_valid_q <= 1'b0;
      g5_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= advance && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
      g2_valid_q <= g1_valid_q && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
      g3_valid_q <= g2_valid_q && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
      g4_valid_q <= g3_valid_q && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
      g5_valid_q <= g4_valid_q && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
    end
  end

  // EDGE TABLE
  wire [8:0] edge_index = g1_base_q + {4'd0, g1_tag_q[F_SLOT+:5]};
  wire [COL_W-1:0] table_col = mz_dec_edgegen_cfg_bg_i ? BG2_EDGE_COL[edge_index*7+:7] : BG1_EDGE_COL[edge_index*7+:7];
  wire [  V_W-1:0] table_shift = mz_dec_edgegen_cfg_bg_i ? BG2_EDGE_SHIFT[{edge_index, mz_dec_edgegen_cfg_set_i}*9+:9] :
      BG1_EDGE_SHIFT[{edge_index, mz_dec_edgegen_cfg_set_i}*9+:9];

  always @(posedge clk) begin
    g1_col_q   <= col_q;
    g1_base_q  <= base_q;
    g1_tag_q   <= item_tag;
    g2_col_q   <= readout ? g1_col_q : table_col;
    g2_shift_q <= readout ? {V_W{1'b0}} : table_shift;
    g2_tag_q   <= g1_tag_q;
    g3_col_q   <= g2_col_q;
    g3_shift_q <= reduce(g2_shift_q, mz_dec_edgegen_cfg_zc_i, 7, 5);
    g3_tag_q   <= g2_tag_q;
    g4_col_q   <= g3_col_q;
    g4_shift_q <= reduce(g3_shift_q, mz_dec_edgegen_cfg_zc_i, 4, 2);
    g4_tag_q   <= g3_tag_q;
    g5_col_q   <= g4_col_q;
    g5_shift_q <= reduce(g4_shift_q, mz_dec_edgegen_cfg_zc_i, 1, 0);
    g5_tag_q   <= g4_tag_q;
  end

  // WORD AND ROTATION
  wire [        8:0] pass_shift = g5_shift_q + {7'd0, g5_tag_q[F_WORD+:2]};
  wire [        1:0] word = pass_shift[1:0] & pass_max;
  // The rotation is below Zc/P, so its top bits are zero below 384 lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        8:0] rot_full = pass_shift >> mz_dec_edgegen_cfg_log2p_i;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   SH_W-1:0] rot = (rot_full[SH_W-1:0] == mz_dec_edgegen_cfg_zp_i) ? {SH_W{1'b0}} : rot_full[SH_W-1:0];
  wire [ APP_AW-1:0] addr = ({{(APP_AW - COL_W) {1'b0}}, g5_col_q} << mz_dec_edgegen_cfg_log2p_i) | {{(APP_AW - 2) {1'b0}}, word};

  wire [ENTRY_W-1:0] entry;
  assign entry[TAG_W-1:0] = g5_tag_q;
  assign entry[F_ROT+:SH_W] = rot;
  assign entry[F_ADDR+:APP_AW] = addr;

  // QUEUE
  reg [ENTRY_W-1:0] fifo_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_q;
  reg [PTR_W-1:0] wr_q;

  wire push = g5_valid_q && !mz_dec_edgegen_start_i && !mz_dec_edgegen_flush_i;
  wire pop = mz_dec_edgegen_pop_i && (count_q != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q    <= {PTR_W{1'b0}};
      wr_q    <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (mz_dec_edgegen_start_i || mz_dec_edgegen_flush_i) begin
      rd_q    <= {PTR_W{1'b0}};
      wr_q    <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + push - pop;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_q[wr_q] <= entry;
    end
  end

  // HEAD REGISTER
  // The pop of the cycle chooses the next head before the register, so the head fields leave a flop
  // straight into the rotation arithmetic downstream. The pop comes from the issue decision, which has
  // time to spare for the select.
  reg  [ENTRY_W-1:0] head_q;
  wire [  PTR_W-1:0] rd_next = rd_q + 1'b1;
  wire [ENTRY_W-1:0] head_stay = (push && wr_q == rd_q) ? entry : head_q;
  wire [ENTRY_W-1:0] head_step = (push && wr_q == rd_next) ? entry : fifo_q[rd_next];

  always @(posedge clk) begin
    if (mz_dec_edgegen_start_i || mz_dec_edgegen_flush_i) begin
      head_q <= fifo_q[0];
    end else if (pop) begin
      head_q <= head_step;
    end else begin
      head_q <= head_stay;
    end
  end

  assign mz_dec_edgegen_head_valid_o = (count_q != {COUNT_W{1'b0}});
  assign mz_dec_edgegen_head_addr_o = head_q[F_ADDR+:APP_AW];
  assign mz_dec_edgegen_head_rot_o = head_q[F_ROT+:SH_W];
  assign mz_dec_edgegen_head_slot_o = head_q[F_SLOT+:5];
  assign mz_dec_edgegen_head_pos_o = head_q[F_POS+:5];
  assign mz_dec_edgegen_head_wslot_o = head_q[F_WSLOT+:5];
  assign mz_dec_edgegen_head_deg_o = head_q[F_DEG+:5];
  assign mz_dec_edgegen_head_bank_o = head_q[F_BANK+:2];
  assign mz_dec_edgegen_head_cm_addr_o = head_q[F_CM+:CM_AW];
  assign mz_dec_edgegen_head_word_o = head_q[F_WORD+:2];
  assign mz_dec_edgegen_head_first_o = head_q[F_FIRST];
  assign mz_dec_edgegen_head_last_o = head_q[F_LAST];
  assign mz_dec_edgegen_head_layer_first_o = head_q[F_LAYER_FIRST];
  assign mz_dec_edgegen_head_iter_first_o = head_q[F_ITER_FIRST];
  assign mz_dec_edgegen_head_iter_last_o = head_q[F_ITER_LAST];
  assign mz_dec_edgegen_head_ipar_o = head_q[F_IPAR];
  assign mz_dec_edgegen_head_soft_o = head_q[F_SOFT];
  assign mz_dec_edgegen_next_valid_o = (count_q > {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign mz_dec_edgegen_next_addr_o = fifo_q[rd_next][F_ADDR+:APP_AW];

endmodule
