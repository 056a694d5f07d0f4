// Byte packer: shifts each block to its address offset and keeps the carry across beats.
module mz_sor_pack (
    input  wire         clk,
    input  wire         rst_n,
    // BEATS IN INGRESS ORDER
    input  wire         mz_sor_pack_in_valid_i,
    output wire         mz_sor_pack_in_ready_o,
    input  wire [511:0] mz_sor_pack_in_data_i,
    input  wire [  6:0] mz_sor_pack_in_count_i,
    input  wire         mz_sor_pack_in_last_i,
    input  wire [  5:0] mz_sor_pack_in_offset_i,
    // DMA WRITE DATA
    output wire         mz_sor_pack_wr_valid_o,
    input  wire         mz_sor_pack_wr_ready_i,
    output wire [511:0] mz_sor_pack_wr_data_o,
    output wire [ 63:0] mz_sor_pack_wr_strb_o,
    output wire         mz_sor_pack_idle_o
);

  // INPUT STAGE
  reg          q0_valid_q;
  reg  [511:0] q0_data_q;
  reg  [ 63:0] q0_strb_q;
  reg          q0_last_q;
  reg  [  5:0] q0_offset_q;
  wire         q0_take;
  wire [ 63:0] in_strb;

  genvar lane;
  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_count
      assign in_strb[lane] = (lane < mz_sor_pack_in_count_i);
    end
  endgenerate

  assign mz_sor_pack_in_ready_o = !q0_valid_q || q0_take;

  wire in_fire = mz_sor_pack_in_valid_i && mz_sor_pack_in_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q0_valid_q <= 1'b0;
    end else if (in_fire) begin
      q0_valid_q <= 1'b1;
    end else if (q0_take) begin
      q0_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      q0_data_q   <= mz_sor_pack_in_data_i;
      q0_strb_q   <= in_strb;
      q0_last_q   <= mz_sor_pack_in_last_i;
      q0_offset_q <= mz_sor_pack_in_offset_i;
    end
  end

  // ROTATION TO THE ADDRESS OFFSET
  wire [511:0] q0_data_rot;
  wire [ 63:0] q0_strb_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (1)
  ) u_rot_data_lo (
      .mz_rrc_rot_data_i  (q0_data_q),
      .mz_rrc_rot_amount_i(q0_offset_q),
      .mz_rrc_rot_data_o  (q0_data_rot)
  );

  mz_rrc_rot #(
      .LANE_W  (1),
      .LANES   (64),
      .LEVEL_LO(0),
      .LEVEL_HI(2),
      .LEFT    (1)
  ) u_rot_strb_lo (
      .mz_rrc_rot_data_i  (q0_strb_q),
      .mz_rrc_rot_amount_i(q0_offset_q),
      .mz_rrc_rot_data_o  (q0_strb_rot)
  );

  reg          q1_valid_q;
  reg  [511:0] q1_data_q;
  reg  [ 63:0] q1_strb_q;
  reg          q1_last_q;
  reg  [  5:0] q1_offset_q;
  wire         q1_take;

  assign q0_take = q0_valid_q && (!q1_valid_q || q1_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else if (q0_take) begin
      q1_valid_q <= 1'b1;
    end else if (q1_take) begin
      q1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q0_take) begin
      q1_data_q   <= q0_data_rot;
      q1_strb_q   <= q0_strb_rot;
      q1_last_q   <= q0_last_q;
      q1_offset_q <= q0_offset_q;
    end
  end

  wire [511:0] q1_data_rot;
  wire [ 63:0] q1_strb_rot;

  mz_rrc_rot #(
      .LANE_W  (8),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (1)
  ) u_rot_data_hi (
      .mz_rrc_rot_data_i  (q1_data_q),
      .mz_rrc_rot_amount_i(q1_offset_q),
      .mz_rrc_rot_data_o  (q1_data_rot)
  );

  mz_rrc_rot #(
      .LANE_W  (1),
      .LANES   (64),
      .LEVEL_LO(3),
      .LEVEL_HI(5),
      .LEFT    (1)
  ) u_rot_strb_hi (
      .mz_rrc_rot_data_i  (q1_strb_q),
      .mz_rrc_rot_amount_i(q1_offset_q),
      .mz_rrc_rot_data_o  (q1_strb_rot)
  );

  reg          q2_valid_q;
  reg  [511:0] q2_data_q;
  reg  [ 63:0] q2_strb_q;
  reg          q2_last_q;
  reg  [ 63:0] q2_low_q;  // lanes below the offset, which come from the carry
  wire         q2_take;

  assign q1_take = q1_valid_q && (!q2_valid_q || q2_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q2_valid_q <= 1'b0;
    end else if (q1_take) begin
      q2_valid_q <= 1'b1;
    end else if (q2_take) begin
      q2_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q1_take) begin
      q2_data_q <= q1_data_rot;
      q2_strb_q <= q1_strb_rot;
      q2_last_q <= q1_last_q;
      q2_low_q  <= ~({64{1'b1}} << q1_offset_q);
    end
  end

  // CARRY AND OUTPUT
  // The lanes below the offset wait for the next beat. After the last beat of a block they go
  // out alone in one more beat, which holds the next block back for a cycle.
  reg          out_valid_q;
  reg  [511:0] out_data_q;
  reg  [ 63:0] out_strb_q;
  reg  [511:0] carry_data_q;
  reg  [ 63:0] carry_strb_q;
  reg          flush_q;
  wire         out_free = !out_valid_q || mz_sor_pack_wr_ready_i;
  wire [511:0] merged;
  wire [ 63:0] q2_carry = q2_strb_q & q2_low_q;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_merge
      assign merged[lane*8+:8] = q2_low_q[lane] ? carry_data_q[lane*8+:8] : q2_data_q[lane*8+:8];
    end
  endgenerate

  assign q2_take = q2_valid_q && out_free && !flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      carry_strb_q <= 64'd0;
      flush_q      <= 1'b0;
    end else if (out_free) begin
      if (flush_q) begin
        out_valid_q  <= 1'b1;
        carry_strb_q <= 64'd0;
        flush_q      <= 1'b0;
      end else if (q2_valid_q) begin
        out_valid_q  <= 1'b1;
        carry_strb_q <= q2_carry;
        flush_q      <= q2_last_q && (|q2_carry);
      end else begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && flush_q) begin
      out_data_q <= carry_data_q;
      out_strb_q <= carry_strb_q;
    end else if (q2_take) begin
      out_data_q   <= merged;
      out_strb_q   <= (q2_strb_q & ~q2_low_q) | (carry_strb_q & q2_low_q);
      carry_data_q <= q2_data_q;
    end
  end

  assign mz_sor_pack_wr_valid_o = out_valid_q;
  assign mz_sor_pack_wr_data_o = out_data_q;
  assign mz_sor_pack_wr_strb_o = out_strb_q;
  assign mz_sor_pack_idle_o = !q0_valid_q && !q1_valid_q && !q2_valid_q && !out_valid_q &&
      !flush_q;

endmodule
