// Phase 2 sequencer: starts each sub-layer's Q reads and APP writes once its minima are final.
module mz_dec_wrseq #(
    parameter integer APP_AW = 7,
    parameter integer SH_W = 9,
    parameter integer Q_BANKS = 3,
    parameter integer MAX_DEG = 19,
    parameter integer ELIG_DELAY = 4  // read issue of the last edge to the first Q read
) (
    input wire clk,
    input wire rst_n,

    // read issue of a decode edge
    input wire              issue_i,
    input wire [APP_AW-1:0] issue_addr_i,
    input wire [  SH_W-1:0] issue_rot_i,
    input wire [       4:0] issue_slot_i,
    input wire [       4:0] issue_deg_i,
    input wire [       1:0] issue_bank_i,
    input wire              issue_last_i,
    input wire              issue_ipar_i,
    input wire              issue_iter_last_i,

    // Q read
    output wire       q_rd_en_o,
    output wire [1:0] q_rd_bank_o,
    output wire [4:0] q_rd_slot_o,

    // APP write, two cycles after its Q read
    output wire              wr_en_o,
    output wire [APP_AW-1:0] wr_addr_o,
    output wire [  SH_W-1:0] wr_rot_o,
    output wire              wr_last_o,       // last write of a sub-layer
    output wire              wr_iter_last_o,  // last write of an iteration
    output wire              wr_ipar_o
);

  localparam integer SINFO_W = APP_AW + SH_W;
  localparam integer SUB_W = 2 + 5 + 1 + 1;  // bank, degree, iteration parity, last of iteration
  integer               i;

  // EDGE SLOT INFORMATION
  // One array per Q bank, so the read needs no address arithmetic.
  wire    [SINFO_W-1:0] sinfo_read[0:Q_BANKS-1];
  wire    [        1:0] sel_bank;
  wire    [        4:0] sel_slot;

  genvar bank;

  generate
    for (bank = 0; bank < Q_BANKS; bank = bank + 1) begin : g_sinfo
      localparam [1:0] BANK = bank;

      reg [SINFO_W-1:0] sinfo_q[0:MAX_DEG-1];

      always @(posedge clk) begin
        if (issue_i && issue_bank_i == BANK) begin
          sinfo_q[issue_slot_i] <= {issue_addr_i, issue_rot_i};
        end
      end

      assign sinfo_read[bank] = sinfo_q[sel_slot];
    end
  endgenerate

  // ELIGIBILITY
  reg [ELIG_DELAY:1] elig_valid_q;
  reg [SUB_W-1:0] elig_q[1:ELIG_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_valid_q <= {ELIG_DELAY{1'b0}};
    end else begin
      elig_valid_q[1] <= issue_i && issue_last_i;
      for (i = 2; i <= ELIG_DELAY; i = i + 1) begin
        elig_valid_q[i] <= elig_valid_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    elig_q[1] <= {issue_bank_i, issue_deg_i, issue_ipar_i, issue_iter_last_i};
    for (i = 2; i <= ELIG_DELAY; i = i + 1) begin
      elig_q[i] <= elig_q[i-1];
    end
  end

  wire             elig = elig_valid_q[ELIG_DELAY];
  wire [SUB_W-1:0] elig_entry = elig_q[ELIG_DELAY];

  // SUB-LAYER ORDER
  // At most Q_BANKS sub-layers are open, so the waiting list never overflows.
  reg  [SUB_W-1:0] wait_q                                                         [0:Q_BANKS-1];
  reg  [      1:0] wait_count_q;
  reg              cur_valid_q;
  reg  [SUB_W-1:0] cur_q;
  reg  [      4:0] cur_slot_q;

  wire             from_wait = !cur_valid_q && (wait_count_q != 2'd0);
  wire             from_elig = !cur_valid_q && (wait_count_q == 2'd0) && elig;
  wire             sel_valid = cur_valid_q || from_wait || from_elig;
  wire [SUB_W-1:0] sel = cur_valid_q ? cur_q : from_wait ? wait_q[0] : elig_entry;
  assign sel_slot = cur_valid_q ? cur_slot_q : 5'd0;
  assign sel_bank = sel[8:7];
  wire [4:0] sel_deg = sel[6:2];
  wire       sel_ipar = sel[1];
  wire       sel_iter_last = sel[0];
  wire       sel_last = (sel_slot == sel_deg - 5'd1);
  wire       wait_push = elig && !from_elig;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= 2'd0;
      cur_valid_q  <= 1'b0;
      cur_q        <= {SUB_W{1'b0}};
      cur_slot_q   <= 5'd0;
    end else begin
      wait_count_q <= wait_count_q + wait_push - from_wait;
      cur_valid_q  <= sel_valid && !sel_last;
      if (sel_valid) begin
        cur_q      <= sel;
        cur_slot_q <= sel_slot + 5'd1;
      end
    end
  end

  genvar entry;

  generate
    for (entry = 0; entry < Q_BANKS; entry = entry + 1) begin : g_wait
      localparam [1:0] INDEX = entry;
      localparam integer ABOVE = (entry + 1 < Q_BANKS) ? entry + 1 : entry;

      always @(posedge clk) begin
        if (from_wait && wait_push && wait_count_q == INDEX + 2'd1) begin
          wait_q[entry] <= elig_entry;
        end else if (from_wait) begin
          wait_q[entry] <= wait_q[ABOVE];
        end else if (wait_push && wait_count_q == INDEX) begin
          wait_q[entry] <= elig_entry;
        end
      end
    end
  endgenerate

  // Q READ, NEW APP VALUE, APP WRITE
  reg               p1_valid_q;
  reg [SINFO_W-1:0] p1_info_q;
  reg               p1_last_q;
  reg               p1_iter_last_q;
  reg               p1_ipar_q;
  reg               p2_valid_q;
  reg [SINFO_W-1:0] p2_info_q;
  reg               p2_last_q;
  reg               p2_iter_last_q;
  reg               p2_ipar_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= sel_valid;
      p2_valid_q <= p1_valid_q;
    end
  end

  always @(posedge clk) begin
    p1_info_q      <= sinfo_read[sel_bank];
    p1_last_q      <= sel_last;
    p1_iter_last_q <= sel_iter_last && sel_last;
    p1_ipar_q      <= sel_ipar;
    p2_info_q      <= p1_info_q;
    p2_last_q      <= p1_last_q;
    p2_iter_last_q <= p1_iter_last_q;
    p2_ipar_q      <= p1_ipar_q;
  end

  assign q_rd_en_o = sel_valid;
  assign q_rd_bank_o = sel_bank;
  assign q_rd_slot_o = sel_slot;
  assign wr_en_o = p2_valid_q;
  assign wr_addr_o = p2_info_q[SINFO_W-1:SH_W];
  assign wr_rot_o = p2_info_q[SH_W-1:0];
  assign wr_last_o = p2_last_q;
  assign wr_iter_last_o = p2_iter_last_q;
  assign wr_ipar_o = p2_ipar_q;

endmodule
