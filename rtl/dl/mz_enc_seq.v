// Encoder op sequencer: systematic columns, core row sums, core parity and extension rows, one op a cycle.
module mz_enc_seq (
    input wire clk,
    input wire rst_n,

    // CODE BLOCK
    input  wire       mz_enc_seq_start_i,
    input  wire       mz_enc_seq_bg_i,         // 0 base graph 1, 1 base graph 2
    input  wire [1:0] mz_enc_seq_last_pass_i,  // P - 1
    output wire       mz_enc_seq_busy_o,

    // BARRIER
    // High when every op issued so far has written the word store before a new op could read it.
    input wire mz_enc_seq_settled_i,
    input wire mz_enc_seq_drained_i,  // nothing at all in the datapath

    // OPS
    output reg       mz_enc_seq_valid_o,
    output reg [4:0] mz_enc_seq_col_o,       // word-store column read
    output reg [8:0] mz_enc_seq_edge_o,      // table edge whose shift is applied
    output reg       mz_enc_seq_no_shift_o,
    output reg       mz_enc_seq_negate_o,    // rotate by Zc minus the table shift
    output reg [1:0] mz_enc_seq_pass_o,
    output reg       mz_enc_seq_first_o,     // first op of a row sum
    output reg       mz_enc_seq_last_o,      // last op of a row sum
    output reg       mz_enc_seq_final_o,     // last pass of the row
    output reg       mz_enc_seq_out_en_o,    // the row sum is a code-word column
    output reg [6:0] mz_enc_seq_out_col_o,
    output reg       mz_enc_seq_store_en_o,  // the row sum is written to the word store
    output reg [4:0] mz_enc_seq_store_col_o
);

  `include "mz_bg_table.vh"

  localparam integer EDGE_W = 9;
  localparam integer ROW_W = 6;
  localparam integer OPS_MAX = 512;  // every index an op counter can form, 265 used for BG1
  localparam integer CORE_ROWS = 4;

  // CONSTANT TABLES
  // Row sums skip the parity column that the row defines: columns Kb and up in the core rows and
  // the diagonal column in each extension row. Rows list their edges in increasing column order,
  // so the kept edges of a row are its leading ones.
  function integer graph_kb;
    input integer bg;
    begin
      graph_kb = (bg == 1) ? MZ_BG1_KB : MZ_BG2_KB;
    end
  endfunction

  function integer graph_rows;
    input integer bg;
    begin
      graph_rows = (bg == 1) ? MZ_BG1_ROWS : MZ_BG2_ROWS;
    end
  endfunction

  function integer row_start;
    input integer bg;
    input integer row;
    begin
      row_start = {23'd0, (bg == 1) ? MZ_BG1_ROW_START[row*9+:9] : MZ_BG2_ROW_START[row*9+:9]};
    end
  endfunction

  function integer row_degree;
    input integer bg;
    input integer row;
    begin
      row_degree = {27'd0, (bg == 1) ? MZ_BG1_ROW_DEG[row*5+:5] : MZ_BG2_ROW_DEG[row*5+:5]};
    end
  endfunction

  function integer edge_col;
    input integer bg;
    input integer edge_index;
    begin
      edge_col = {
        25'd0, (bg == 1) ? MZ_BG1_EDGE_COL[edge_index*7+:7] : MZ_BG2_EDGE_COL[edge_index*7+:7]
      };
    end
  endfunction

  function integer kept;
    input integer bg;
    input integer row;
    input integer col;
    begin
      kept = (col < graph_kb(bg) + ((row >= CORE_ROWS) ? 4 : 0)) ? 1 : 0;
    end
  endfunction

  // One field per kept edge: 0 edge index, 1 column, 2 row, 3 first of row, 4 last of row
  function [OPS_MAX*EDGE_W-1:0] op_table;
    input integer bg;
    input integer field;
    integer row;
    integer offset;
    integer count;
    integer last_kept;
    integer edge_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer col;  // column numbers fit in seven bits
    /* verilator lint_on UNUSEDSIGNAL */
    reg [EDGE_W-1:0] value;
    begin
      op_table = {(OPS_MAX * EDGE_W) {1'b0}};
      count = 0;
      for (row = 0; row < graph_rows(bg); row = row + 1) begin
        last_kept = 0;
        for (offset = 0; offset < row_degree(bg, row); offset = offset + 1) begin
          if (kept(bg, row, edge_col(bg, row_start(bg, row) + offset)) == 1) begin
            last_kept = offset;
          end
        end
        for (offset = 0; offset <= last_kept; offset = offset + 1) begin
          edge_index = row_start(bg, row) + offset;
          col = edge_col(bg, edge_index);
          case (field)
            0: value = edge_index[EDGE_W-1:0];
            1: value = col[EDGE_W-1:0];
            2: value = row[EDGE_W-1:0];
            3: value = {8'd0, (offset == 0)};
            default: value = {8'd0, (offset == last_kept)};
          endcase
          op_table[count*EDGE_W+:EDGE_W] = value;
          count = count + 1;
        end
      end
    end
  endfunction

  // Kept edges of the core rows (which = 0) or of all rows (which = 1)
  function integer op_count;
    input integer bg;
    input integer which;
    integer row;
    integer offset;
    begin
      op_count = 0;
      for (row = 0; row < ((which == 0) ? CORE_ROWS : graph_rows(bg)); row = row + 1) begin
        for (offset = 0; offset < row_degree(bg, row); offset = offset + 1) begin
          op_count = op_count + kept(bg, row, edge_col(bg, row_start(bg, row) + offset));
        end
      end
    end
  endfunction

  // Edge of column Kb in a core row, whose shift the core parity solution undoes
  function integer parity_edge;
    input integer bg;
    input integer row;
    integer offset;
    begin
      parity_edge = 0;
      for (offset = 0; offset < row_degree(bg, row); offset = offset + 1) begin
        if (edge_col(bg, row_start(bg, row) + offset) == graph_kb(bg)) begin
          parity_edge = row_start(bg, row) + offset;
        end
      end
    end
  endfunction

  localparam [OPS_MAX*EDGE_W-1:0] BG1_EDGE = op_table(1, 0);
  localparam [OPS_MAX*EDGE_W-1:0] BG1_COL = op_table(1, 1);
  localparam [OPS_MAX*EDGE_W-1:0] BG1_ROW = op_table(1, 2);
  localparam [OPS_MAX*EDGE_W-1:0] BG1_FIRST = op_table(1, 3);
  localparam [OPS_MAX*EDGE_W-1:0] BG1_LAST = op_table(1, 4);
  localparam [OPS_MAX*EDGE_W-1:0] BG2_EDGE = op_table(2, 0);
  localparam [OPS_MAX*EDGE_W-1:0] BG2_COL = op_table(2, 1);
  localparam [OPS_MAX*EDGE_W-1:0] BG2_ROW = op_table(2, 2);
  localparam [OPS_MAX*EDGE_W-1:0] BG2_FIRST = op_table(2, 3);
  localparam [OPS_MAX*EDGE_W-1:0] BG2_LAST = op_table(2, 4);
  localparam integer BG1_CORE_OPS = op_count(1, 0);
  localparam integer BG1_OPS = op_count(1, 1);
  localparam integer BG2_CORE_OPS = op_count(2, 0);
  localparam integer BG2_OPS = op_count(2, 1);

  // The core's first parity column has one shift b in rows 0 and 3 and another, c, in the middle
  // row (1 for BG1, 2 for BG2). The sum of the four core rows leaves c on that column alone.
  localparam integer BG1_EDGE_B_INDEX = parity_edge(1, 0);
  localparam integer BG1_EDGE_C_INDEX = parity_edge(1, 1);
  localparam integer BG2_EDGE_B_INDEX = parity_edge(2, 0);
  localparam integer BG2_EDGE_C_INDEX = parity_edge(2, 2);
  localparam [EDGE_W-1:0] BG1_EDGE_B = BG1_EDGE_B_INDEX[EDGE_W-1:0];
  localparam [EDGE_W-1:0] BG1_EDGE_C = BG1_EDGE_C_INDEX[EDGE_W-1:0];
  localparam [EDGE_W-1:0] BG2_EDGE_B = BG2_EDGE_B_INDEX[EDGE_W-1:0];
  localparam [EDGE_W-1:0] BG2_EDGE_C = BG2_EDGE_C_INDEX[EDGE_W-1:0];

  // PHASES
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_SYS = 3'd1;  // systematic columns 2 to Kb - 1 out
  localparam [2:0] PH_CORE = 3'd2;  // core row sums into the word store
  localparam [2:0] PH_PARITY = 3'd3;  // core parity columns
  localparam [2:0] PH_EXT = 3'd4;  // extension parity columns
  localparam [2:0] PH_END = 3'd5;

  reg [2:0] phase_q;
  reg [8:0] index_q;
  reg [8:0] row_index_q;
  reg [1:0] pass_q;
  reg bg_q;
  reg [1:0] last_pass_q;

  wire [4:0] kb = bg_q ? MZ_BG2_KB[4:0] : MZ_BG1_KB[4:0];
  wire [8:0] core_ops = bg_q ? BG2_CORE_OPS[8:0] : BG1_CORE_OPS[8:0];
  wire [8:0] all_ops = bg_q ? BG2_OPS[8:0] : BG1_OPS[8:0];
  wire [4:0] sum_col = kb + 5'd4;  // row sums of core rows 0 to 3 sit in columns Kb + 4 to Kb + 7

  // TABLE OP
  wire [8:0] table_edge = bg_q ? BG2_EDGE[index_q*EDGE_W+:EDGE_W] : BG1_EDGE[index_q*EDGE_W+:EDGE_W];
  wire [4:0] table_col = bg_q ? BG2_COL[index_q*EDGE_W+:5] : BG1_COL[index_q*EDGE_W+:5];
  wire [ROW_W-1:0] table_row = bg_q ? BG2_ROW[index_q*EDGE_W+:ROW_W] : BG1_ROW[index_q*EDGE_W+:ROW_W];
  wire table_first = bg_q ? BG2_FIRST[index_q*EDGE_W] : BG1_FIRST[index_q*EDGE_W];
  wire table_last = bg_q ? BG2_LAST[index_q*EDGE_W] : BG1_LAST[index_q*EDGE_W];

  // PARITY OPS
  // p_a = P^-c (sum of the four row sums), p_b = s_0 + P^b p_a, p_d = s_3 + P^b p_a, and p_c from
  // row 2 (BG1, s_2 + p_d) or row 1 (BG2, s_1 + p_b). Ops 4 and 8 read parity written just before.
  reg [4:0] micro_col;
  reg micro_shift;
  reg micro_c;
  reg [4:0] micro_store;

  always @(*) begin
    micro_col   = sum_col;
    micro_shift = 1'b0;
    micro_c     = 1'b0;
    micro_store = kb;
    case (index_q[3:0])
      4'd0: begin
        micro_col   = sum_col;
        micro_shift = 1'b1;
        micro_c     = 1'b1;
      end
      4'd1: begin
        micro_col   = sum_col + 5'd1;
        micro_shift = 1'b1;
        micro_c     = 1'b1;
      end
      4'd2: begin
        micro_col   = sum_col + 5'd2;
        micro_shift = 1'b1;
        micro_c     = 1'b1;
      end
      4'd3: begin
        micro_col   = sum_col + 5'd3;
        micro_shift = 1'b1;
        micro_c     = 1'b1;
        micro_store = kb;
      end
      4'd4: micro_col = sum_col;
      4'd5: begin
        micro_col   = kb;
        micro_shift = 1'b1;
        micro_store = kb + 5'd1;
      end
      4'd6: micro_col = sum_col + 5'd3;
      4'd7: begin
        micro_col   = kb;
        micro_shift = 1'b1;
        micro_store = kb + 5'd3;
      end
      4'd8: micro_col = bg_q ? sum_col + 5'd1 : sum_col + 5'd2;
      default: begin
        micro_col   = bg_q ? kb + 5'd1 : kb + 5'd3;
        micro_store = kb + 5'd2;
      end
    endcase
  end

  wire [8:0] micro_edge = micro_c ? (bg_q ? BG2_EDGE_C : BG1_EDGE_C) : (bg_q ? BG2_EDGE_B : BG1_EDGE_B);
  wire micro_first = (index_q == 9'd0) || (index_q == 9'd4) || (index_q == 9'd6) || (index_q == 9'd8);
  wire micro_last = (index_q == 9'd3) || (index_q == 9'd5) || (index_q == 9'd7) || (index_q == 9'd9);

  // CURRENT OP
  reg op_first;
  reg op_last;
  reg op_barrier;
  reg [4:0] op_col;
  reg [8:0] op_edge;
  reg op_no_shift;
  reg op_negate;
  reg op_out_en;
  reg [6:0] op_out_col;
  reg op_store_en;
  reg [4:0] op_store_col;

  always @(*) begin
    op_first     = 1'b1;
    op_last      = 1'b1;
    op_barrier   = 1'b0;
    op_col       = index_q[4:0];
    op_edge      = 9'd0;
    op_no_shift  = 1'b1;
    op_negate    = 1'b0;
    op_out_en    = 1'b0;
    op_out_col   = {2'd0, index_q[4:0]} - 7'd2;
    op_store_en  = 1'b0;
    op_store_col = sum_col + table_row[4:0];
    case (phase_q)
      PH_CORE: begin
        op_first    = table_first;
        op_last     = table_last;
        op_col      = table_col;
        op_edge     = table_edge;
        op_no_shift = 1'b0;
        op_store_en = table_last;
      end
      PH_PARITY: begin
        op_first = micro_first;
        op_last = micro_last;
        op_barrier   = (pass_q == 2'd0) && ((index_q == 9'd0) || (index_q == 9'd4) || (index_q == 9'd8));
        op_col = micro_col;
        op_edge = micro_edge;
        op_no_shift = !micro_shift;
        op_negate = micro_c;
        op_out_en = micro_last;
        op_out_col = {2'd0, micro_store} - 7'd2;
        op_store_en = micro_last;
        op_store_col = micro_store;
      end
      PH_EXT: begin
        op_first    = table_first;
        op_last     = table_last;
        op_barrier  = (pass_q == 2'd0) && (index_q == core_ops);
        op_col      = table_col;
        op_edge     = table_edge;
        op_no_shift = 1'b0;
        op_out_en   = table_last;
        op_out_col  = {2'd0, kb} + {1'b0, table_row} - 7'd2;
      end
      default: begin
        op_out_en = 1'b1;
      end
    endcase
  end

  // ISSUE
  wire issuing = ((phase_q == PH_SYS) || (phase_q == PH_CORE) || (phase_q == PH_PARITY) ||
      (phase_q == PH_EXT)) && (!op_barrier || mz_enc_seq_settled_i);
  wire pass_done = (pass_q == last_pass_q);
  wire row_done = issuing && op_last && pass_done;
  wire [8:0] row_first = op_first ? index_q : row_index_q;
  wire [8:0] phase_end = (phase_q == PH_SYS) ? {4'd0, kb} - 9'd1 :
      (phase_q == PH_CORE) ? core_ops - 9'd1 : (phase_q == PH_PARITY) ? 9'd9 : all_ops - 9'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= PH_IDLE;
      index_q     <= 9'd0;
      row_index_q <= 9'd0;
      pass_q      <= 2'd0;
      bg_q        <= 1'b0;
      last_pass_q <= 2'd0;
    end else begin
      if (phase_q == PH_IDLE) begin
        if (mz_enc_seq_start_i) begin
          phase_q     <= PH_SYS;
          index_q     <= 9'd2;
          pass_q      <= 2'd0;
          bg_q        <= mz_enc_seq_bg_i;
          last_pass_q <= mz_enc_seq_last_pass_i;
        end
      end else if (phase_q == PH_END) begin
        if (mz_enc_seq_drained_i) begin
          phase_q <= PH_IDLE;
        end
      end else if (issuing) begin
        row_index_q <= row_first;
        if (op_last && !pass_done) begin
          pass_q  <= pass_q + 2'd1;
          index_q <= row_first;
        end else begin
          if (op_last) begin
            pass_q <= 2'd0;
          end
          if (row_done && (index_q == phase_end)) begin
            case (phase_q)
              PH_SYS: begin
                phase_q <= PH_CORE;
                index_q <= 9'd0;
              end
              PH_CORE: begin
                phase_q <= PH_PARITY;
                index_q <= 9'd0;
              end
              PH_PARITY: begin
                phase_q <= PH_EXT;
                index_q <= core_ops;
              end
              default: begin
                phase_q <= PH_END;
                index_q <= 9'd0;
              end
            endcase
          end else begin
            index_q <= index_q + 9'd1;
          end
        end
      end
    end
  end

  assign mz_enc_seq_busy_o = (phase_q != PH_IDLE);

  // OP REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_enc_seq_valid_o <= 1'b0;
    end else begin
      mz_enc_seq_valid_o <= issuing;
    end
  end

  always @(posedge clk) begin
    mz_enc_seq_col_o       <= op_col;
    mz_enc_seq_edge_o      <= op_edge;
    mz_enc_seq_no_shift_o  <= op_no_shift;
    mz_enc_seq_negate_o    <= op_negate;
    mz_enc_seq_pass_o      <= pass_q;
    mz_enc_seq_first_o     <= op_first;
    mz_enc_seq_last_o      <= op_last;
    mz_enc_seq_final_o     <= pass_done;
    mz_enc_seq_out_en_o    <= op_out_en;
    mz_enc_seq_out_col_o   <= op_out_col;
    mz_enc_seq_store_en_o  <= op_store_en;
    mz_enc_seq_store_col_o <= op_store_col;
  end

endmodule
