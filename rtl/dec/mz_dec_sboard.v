// Word scoreboard and stored rotations of the APP memory, looked up a cycle ahead of the read issue.
module mz_dec_sboard #(
    parameter integer LANES = 384,
    parameter integer MAXP = 384 / LANES,  // derived, never overridden
    parameter integer APP_AW = $clog2(68 * MAXP),  // derived, never overridden
    parameter integer SH_W = $clog2(LANES + 1)  // derived, never overridden
) (
    input wire clk,
    input wire rst_n,

    input wire            mz_dec_sboard_clear_i,  // every word idle and in rotation 0
    input wire [SH_W-1:0] mz_dec_sboard_zp_i,

    // edge queue
    input wire              mz_dec_sboard_start_i,
    input wire              mz_dec_sboard_head_valid_i,
    input wire [APP_AW-1:0] mz_dec_sboard_head_addr_i,
    input wire [  SH_W-1:0] mz_dec_sboard_head_rot_i,
    input wire              mz_dec_sboard_next_valid_i,
    input wire [APP_AW-1:0] mz_dec_sboard_next_addr_i,

    // issues
    input wire              mz_dec_sboard_pop_i,         // any read issue
    input wire              mz_dec_sboard_read_i,        // decode read issue
    input wire              mz_dec_sboard_write_i,
    input wire [APP_AW-1:0] mz_dec_sboard_write_addr_i,
    input wire [  SH_W-1:0] mz_dec_sboard_write_rot_i,

    // head
    output wire               mz_dec_sboard_head_ok_o,    // lookups valid for the head
    output wire               mz_dec_sboard_head_pend_o,
    output wire               mz_dec_sboard_head_same_o,  // the head word is stored in the head's rotation
    output wire [   SH_W-1:0] mz_dec_sboard_right_o,
    output wire [   SH_W-1:0] mz_dec_sboard_left_o,
    output wire [68*MAXP-1:0] mz_dec_sboard_pend_o
);

  localparam integer APP_DEPTH = 68 * MAXP;

  integer                 i;

  // PENDING WORDS AND STORED ROTATIONS
  // A word is pending from its read issue to its write issue, and is stored in the rotation of its
  // last writer.
  reg     [APP_DEPTH-1:0] pend_q;
  reg     [     SH_W-1:0] rot_store_q[0:APP_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {APP_DEPTH{1'b0}};
      for (i = 0; i < APP_DEPTH; i = i + 1) begin
        rot_store_q[i] <= {SH_W{1'b0}};
      end
    end else if (mz_dec_sboard_clear_i) begin
      pend_q <= {APP_DEPTH{1'b0}};
      for (i = 0; i < APP_DEPTH; i = i + 1) begin
        rot_store_q[i] <= {SH_W{1'b0}};
      end
    end else begin
      if (mz_dec_sboard_read_i) begin
        pend_q[mz_dec_sboard_head_addr_i] <= 1'b1;
      end
      if (mz_dec_sboard_write_i) begin
        pend_q[mz_dec_sboard_write_addr_i] <= 1'b0;
        rot_store_q[mz_dec_sboard_write_addr_i] <= mz_dec_sboard_write_rot_i;
      end
    end
  end

  // LOOKUP
  // The pending bit and stored rotation of the queue head are looked up a cycle early for both
  // candidate heads, then corrected for the read and write issued since. The lookups read copies
  // padded with zeros to every address, so that no read passes the end.
  localparam integer ADDR_SPAN = 1 << APP_AW;

  wire [ADDR_SPAN-1:0] pend_all = {{(ADDR_SPAN - APP_DEPTH) {1'b0}}, pend_q};
  wire [     SH_W-1:0] rot_all  [0:ADDR_SPAN-1];

  genvar word;

  generate
    for (word = 0; word < ADDR_SPAN; word = word + 1) begin : g_rot
      if (word < APP_DEPTH) begin : g_stored
        assign rot_all[word] = rot_store_q[word];
      end else begin : g_pad
        assign rot_all[word] = {SH_W{1'b0}};
      end
    end
  endgenerate

  reg              look_head_q;
  reg [  SH_W-1:0] look_head_rot_q;
  reg [  SH_W-1:0] look_next_rot_q;
  reg [  SH_W-1:0] write_prev_rot_q;
  reg              look_next_q;
  reg              look_head_ok_q;
  reg              look_next_ok_q;
  reg              popped_q;
  reg              read_prev_q;
  reg [APP_AW-1:0] read_prev_addr_q;
  reg              write_prev_q;
  reg [APP_AW-1:0] write_prev_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_head_q       <= 1'b0;
      look_head_rot_q   <= {SH_W{1'b0}};
      look_next_rot_q   <= {SH_W{1'b0}};
      write_prev_rot_q  <= {SH_W{1'b0}};
      look_next_q       <= 1'b0;
      look_head_ok_q    <= 1'b0;
      look_next_ok_q    <= 1'b0;
      popped_q          <= 1'b0;
      read_prev_q       <= 1'b0;
      read_prev_addr_q  <= {APP_AW{1'b0}};
      write_prev_q      <= 1'b0;
      write_prev_addr_q <= {APP_AW{1'b0}};
    end else begin
      look_head_q       <= pend_all[mz_dec_sboard_head_addr_i];
      look_head_rot_q   <= rot_all[mz_dec_sboard_head_addr_i];
      look_next_rot_q   <= rot_all[mz_dec_sboard_next_addr_i];
      write_prev_rot_q  <= mz_dec_sboard_write_rot_i;
      look_next_q       <= pend_all[mz_dec_sboard_next_addr_i];
      look_head_ok_q    <= mz_dec_sboard_head_valid_i && !mz_dec_sboard_start_i;
      look_next_ok_q    <= mz_dec_sboard_next_valid_i && !mz_dec_sboard_start_i;
      popped_q          <= mz_dec_sboard_pop_i;
      read_prev_q       <= mz_dec_sboard_read_i;
      read_prev_addr_q  <= mz_dec_sboard_head_addr_i;
      write_prev_q      <= mz_dec_sboard_write_i;
      write_prev_addr_q <= mz_dec_sboard_write_addr_i;
    end
  end

  wire write_prev_head = write_prev_q && (write_prev_addr_q == mz_dec_sboard_head_addr_i);
  wire look_pend = popped_q ? look_next_q : look_head_q;
  wire [SH_W-1:0] look_rot = popped_q ? look_next_rot_q : look_head_rot_q;
  wire [SH_W-1:0] head_stored = write_prev_head ? write_prev_rot_q : look_rot;

  // SHIFT AMOUNTS
  wire [SH_W:0] right_diff = {1'b0, mz_dec_sboard_head_rot_i} - {1'b0, head_stored};
  wire [SH_W:0] left_diff = {1'b0, head_stored} - {1'b0, mz_dec_sboard_head_rot_i};

  assign mz_dec_sboard_head_ok_o = popped_q ? look_next_ok_q : look_head_ok_q;
  assign mz_dec_sboard_head_pend_o = (look_pend && !write_prev_head) || (read_prev_q && read_prev_addr_q == mz_dec_sboard_head_addr_i);
  assign mz_dec_sboard_head_same_o = (mz_dec_sboard_head_rot_i == head_stored);
  assign mz_dec_sboard_right_o = right_diff[SH_W] ? right_diff[SH_W-1:0] + mz_dec_sboard_zp_i : right_diff[SH_W-1:0];
  assign mz_dec_sboard_left_o = left_diff[SH_W] ? left_diff[SH_W-1:0] + mz_dec_sboard_zp_i : left_diff[SH_W-1:0];
  assign mz_dec_sboard_pend_o = pend_q;

endmodule
