// Formal harness of mz_sor_pack: every byte of each block strobed once, at its own address.
module mz_sor_pack_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       offer,       // the source offers a beat when it has one
    input wire [5:0] new_offset,
    input wire [7:0] new_bytes,
    input wire       wr_ready
);

  localparam MAX_BYTES = 192;  // E of a block, up to three input beats
  localparam DEPTH = 4;  // blocks between the source and the write port

  // PROBES
  // Registers of the packer, tied by the proof script, for the helper assertions.
  wire        probe_q0_valid;
  wire [63:0] probe_q0_strb;
  wire        probe_q0_last;
  wire [ 5:0] probe_q0_offset;
  wire        probe_q1_valid;
  wire [63:0] probe_q1_strb;
  wire        probe_q1_last;
  wire [ 5:0] probe_q1_offset;
  wire        probe_q2_valid;
  wire [63:0] probe_q2_strb;
  wire        probe_q2_last;
  wire [63:0] probe_q2_low;
  wire        probe_out_valid;
  wire [63:0] probe_carry_strb;
  wire        probe_flush;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // BLOCKS IN FLIGHT
  // A block is written as ceil((offset + E) / 64) beats from its aligned address, and beat n
  // lane l carries the block's byte 64 n + l - offset.
  reg  [5:0] pend_offset_q[0:DEPTH-1];
  reg  [7:0] pend_bytes_q [0:DEPTH-1];
  reg  [1:0] pend_head_q;
  reg  [1:0] pend_tail_q;
  reg  [2:0] pend_count_q;
  reg  [1:0] out_beat_q;

  // SOURCE
  // Blocks follow each other, each with its own offset and length. A beat carries 64 bytes, and
  // the last one the rest. An offered beat is held until taken.
  reg        src_active_q;
  reg  [1:0] src_slot_q;
  reg  [1:0] src_beat_q;
  reg  [5:0] src_offset_q;
  reg  [7:0] src_bytes_q;
  reg        offer_wait_q;
  wire       in_ready;
  wire       in_valid = src_active_q && offer;
  wire [8:0] src_done = {src_beat_q, 6'd0} + 9'd64;
  wire       in_last = (src_done >= {1'b0, src_bytes_q});
  wire [8:0] src_left = {1'b0, src_bytes_q} - {src_beat_q, 6'd0};
  wire [6:0] in_count = in_last ? src_left[6:0] : 7'd64;
  wire       in_fire = in_valid && in_ready;
  wire       start_block = !src_active_q && (pend_count_q < DEPTH - 1);

  always @(posedge clk) begin
    offer_wait_q <= in_valid && !in_ready;
  end

  always @(*) begin
    if (started && offer_wait_q) begin
      assume(offer);
    end
    assume(new_bytes != 8'd0 && new_bytes <= MAX_BYTES);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_active_q <= 1'b0;
      src_slot_q   <= 2'd0;
      src_beat_q   <= 2'd0;
      src_offset_q <= 6'd0;
      src_bytes_q  <= 8'd0;
    end else if (start_block) begin
      src_active_q <= 1'b1;
      src_slot_q   <= pend_tail_q;
      src_beat_q   <= 2'd0;
      src_offset_q <= new_offset;
      src_bytes_q  <= new_bytes;
    end else if (in_fire) begin
      src_beat_q <= src_beat_q + 2'd1;
      if (in_last) begin
        src_active_q <= 1'b0;
      end
    end
  end

  // PACKER
  // The data path is left out, because the properties are about strobes only.
  wire        wr_valid;
  wire [63:0] wr_strb;

  mz_sor_pack u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mz_sor_pack_in_valid_i (in_valid),
      .mz_sor_pack_in_ready_o (in_ready),
      .mz_sor_pack_in_data_i  (512'd0),
      .mz_sor_pack_in_count_i (in_count),
      .mz_sor_pack_in_last_i  (in_last),
      .mz_sor_pack_in_offset_i(src_offset_q),
      .mz_sor_pack_wr_valid_o (wr_valid),
      .mz_sor_pack_wr_ready_i (wr_ready),
      .mz_sor_pack_wr_data_o  (),
      .mz_sor_pack_wr_strb_o  (wr_strb),
      .mz_sor_pack_idle_o     ()
  );

  // OUTPUT ACCOUNTING
  wire       wr_fire = wr_valid && wr_ready;
  wire [5:0] head_offset = pend_offset_q[pend_head_q];
  wire [7:0] head_bytes = pend_bytes_q[pend_head_q];
  wire [8:0] head_end = {3'd0, head_offset} + {1'b0, head_bytes};
  wire [8:0] beat_base = {1'b0, out_beat_q, 6'd0};
  wire       head_done = (beat_base + 9'd64 >= head_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_head_q  <= 2'd0;
      pend_tail_q  <= 2'd0;
      pend_count_q <= 3'd0;
      out_beat_q   <= 2'd0;
    end else begin
      if (start_block) begin
        pend_tail_q <= pend_tail_q + 2'd1;
      end
      if (wr_fire) begin
        if (head_done) begin
          pend_head_q <= pend_head_q + 2'd1;
          out_beat_q  <= 2'd0;
        end else begin
          out_beat_q <= out_beat_q + 2'd1;
        end
      end
      pend_count_q <= pend_count_q + {2'd0, start_block} - {2'd0, wr_fire && head_done};
    end
  end

  always @(posedge clk) begin
    if (rst_n && start_block) begin
      pend_offset_q[pend_tail_q] <= new_offset;
      pend_bytes_q[pend_tail_q]  <= new_bytes;
    end
  end

  // SHADOW OF THE PACKER STAGES
  // Each stage's beat is named by its block (slot, offset, E) and its input beat index. The
  // carry names the last beat that left the third stage.
  reg [1:0] sh0_slot_q, sh1_slot_q, sh2_slot_q, shc_slot_q, sho_slot_q;
  reg [1:0] sh0_beat_q, sh1_beat_q, sh2_beat_q, shc_beat_q, sho_beat_q;
  reg [5:0] sh0_offset_q, sh1_offset_q, sh2_offset_q, shc_offset_q;
  reg [7:0] sh0_bytes_q, sh1_bytes_q, sh2_bytes_q, shc_bytes_q;
  reg       shc_any_q;  // a beat has left the third stage since reset
  reg       shc_open_q;  // its carry lanes are still to be written

  wire out_free = !probe_out_valid || wr_ready;
  wire q2_take = probe_q2_valid && out_free && !probe_flush;
  wire q1_take = probe_q1_valid && (!probe_q2_valid || q2_take);
  wire q0_take = probe_q0_valid && (!probe_q1_valid || q1_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shc_any_q  <= 1'b0;
      shc_open_q <= 1'b0;
    end else if (out_free && probe_flush) begin
      shc_open_q <= 1'b0;
    end else if (q2_take) begin
      shc_any_q  <= 1'b1;
      shc_open_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_fire) begin
        sh0_slot_q   <= src_slot_q;
        sh0_beat_q   <= src_beat_q;
        sh0_offset_q <= src_offset_q;
        sh0_bytes_q  <= src_bytes_q;
      end
      if (q0_take) begin
        sh1_slot_q   <= sh0_slot_q;
        sh1_beat_q   <= sh0_beat_q;
        sh1_offset_q <= sh0_offset_q;
        sh1_bytes_q  <= sh0_bytes_q;
      end
      if (q1_take) begin
        sh2_slot_q   <= sh1_slot_q;
        sh2_beat_q   <= sh1_beat_q;
        sh2_offset_q <= sh1_offset_q;
        sh2_bytes_q  <= sh1_bytes_q;
      end
      if (out_free && probe_flush) begin
        sho_slot_q <= shc_slot_q;
        sho_beat_q <= shc_beat_q + 2'd1;
      end else if (q2_take) begin
        sho_slot_q   <= sh2_slot_q;
        sho_beat_q   <= sh2_beat_q;
        shc_slot_q   <= sh2_slot_q;
        shc_beat_q   <= sh2_beat_q;
        shc_offset_q <= sh2_offset_q;
        shc_bytes_q  <= sh2_bytes_q;
      end
    end
  end

  // Lane l of the input beat is byte 64 b + l of the block.
  function automatic in_lane(input [1:0] beat, input [5:0] lane, input [7:0] bytes);
    in_lane = ({1'b0, beat, lane} < {1'b0, bytes});
  endfunction

  function automatic is_last(input [1:0] beat, input [7:0] bytes);
    is_last = ({1'b0, beat, 6'd0} + 9'd64 >= {1'b0, bytes});
  endfunction

  // Beat that follows: the next of the block, or the first of the next block.
  function automatic [3:0] next_of(input [1:0] slot, input [1:0] beat, input [7:0] bytes);
    next_of = is_last(beat, bytes) ? {slot + 2'd1, 2'd0} : {slot, beat + 2'd1};
  endfunction

  wire [3:0] after_carry = shc_any_q ? next_of(shc_slot_q, shc_beat_q, shc_bytes_q) : 4'd0;
  wire [3:0] after_q2 = probe_q2_valid ? next_of(sh2_slot_q, sh2_beat_q, sh2_bytes_q) : after_carry;
  wire [3:0] after_q1 = probe_q1_valid ? next_of(sh1_slot_q, sh1_beat_q, sh1_bytes_q) : after_q2;
  wire [3:0] after_q0 = probe_q0_valid ? next_of(sh0_slot_q, sh0_beat_q, sh0_bytes_q) : after_q1;
  wire       carry_flush = is_last(shc_beat_q, shc_bytes_q) &&
      ({3'd0, shc_offset_q} + {1'b0, shc_bytes_q} > {1'b0, shc_beat_q, 6'd0} + 9'd64);
  wire [3:0] out_next = probe_flush ? {shc_slot_q, shc_beat_q + 2'd1} : !shc_any_q ? 4'd0 :
      (shc_open_q && !is_last(shc_beat_q, shc_bytes_q)) ? {shc_slot_q, shc_beat_q + 2'd1} :
      {shc_slot_q + 2'd1, 2'd0};

  reg [63:0] expected_strb;
  reg [63:0] expected_q0;
  reg [63:0] expected_q1;
  reg [63:0] expected_q2;
  reg [63:0] expected_low;
  reg [63:0] expected_carry;
  integer    index;

  always @(*) begin
    for (index = 0; index < 64; index = index + 1) begin
      expected_strb[index] = (beat_base + index >= {3'd0, head_offset}) &&
          (beat_base + index < head_end);
      expected_q0[index] = in_lane(sh0_beat_q, index, sh0_bytes_q);
      expected_q1[index] = in_lane(sh1_beat_q, index - {3'd0, sh1_offset_q[2:0]}, sh1_bytes_q);
      expected_q2[index] = in_lane(sh2_beat_q, index - sh2_offset_q, sh2_bytes_q);
      expected_low[index] = (index < sh2_offset_q);
      expected_carry[index] = shc_open_q && (index < shc_offset_q) &&
          in_lane(shc_beat_q, index - shc_offset_q, shc_bytes_q);
    end
  end

  function automatic live(input [1:0] slot, input [1:0] head, input [2:0] count);
    live = ({1'b0, slot - head} < count);
  endfunction

  // ENTRIES OF THE STAGES' BLOCKS
  wire [5:0] src_entry_offset = pend_offset_q[src_slot_q];
  wire [7:0] src_entry_bytes = pend_bytes_q[src_slot_q];
  wire [5:0] sh0_entry_offset = pend_offset_q[sh0_slot_q];
  wire [7:0] sh0_entry_bytes = pend_bytes_q[sh0_slot_q];
  wire [5:0] sh1_entry_offset = pend_offset_q[sh1_slot_q];
  wire [7:0] sh1_entry_bytes = pend_bytes_q[sh1_slot_q];
  wire [5:0] sh2_entry_offset = pend_offset_q[sh2_slot_q];
  wire [7:0] sh2_entry_bytes = pend_bytes_q[sh2_slot_q];
  wire [5:0] shc_entry_offset = pend_offset_q[shc_slot_q];
  wire [7:0] shc_entry_bytes = pend_bytes_q[shc_slot_q];

  // PROPERTIES
  // Beat by beat, the strobes are exactly the bytes of the head block that fall in the beat, so
  // each byte of a block is written once and none outside it. The beats of a block end with the
  // one that holds its last byte. Every assertion is an implication, with reset in its condition.
  wire run = rst_n;
  wire carry_live = probe_flush || (shc_open_q && !is_last(shc_beat_q, shc_bytes_q));

  always @(*) begin
    assert(!(run && wr_valid) || pend_count_q != 3'd0);
    assert(!(run && wr_valid) || wr_strb == expected_strb);
  end

  // HELPERS
  always @(*) begin
    // Blocks in flight
    assert(!run || pend_count_q == {1'b0, pend_tail_q - pend_head_q});
    assert(!run || pend_count_q <= 3'd3);
    assert(!(run && src_active_q) || src_slot_q == pend_tail_q - 2'd1);
    assert(!(run && src_active_q) || (src_offset_q == src_entry_offset && src_bytes_q == src_entry_bytes));
    assert(!(run && src_active_q) || {1'b0, src_beat_q, 6'd0} < {1'b0, src_bytes_q});
    assert(!(run && src_active_q) || {src_slot_q, src_beat_q} == after_q0);
    assert(!(run && !src_active_q) || after_q0 == {pend_tail_q, 2'd0});

    // Input stages
    assert(!(run && probe_q0_valid) || live(sh0_slot_q, pend_head_q, pend_count_q));
    assert(!(run && probe_q0_valid) || (sh0_offset_q == sh0_entry_offset && sh0_bytes_q == sh0_entry_bytes));
    assert(!(run && probe_q0_valid) || {sh0_slot_q, sh0_beat_q} == after_q1);
    assert(!(run && probe_q0_valid) || {1'b0, sh0_beat_q, 6'd0} < {1'b0, sh0_bytes_q});
    assert(!(run && probe_q0_valid) || probe_q0_strb == expected_q0);
    assert(!(run && probe_q0_valid) || probe_q0_offset == sh0_offset_q);
    assert(!(run && probe_q0_valid) || probe_q0_last == is_last(sh0_beat_q, sh0_bytes_q));
    assert(!(run && probe_q1_valid) || live(sh1_slot_q, pend_head_q, pend_count_q));
    assert(!(run && probe_q1_valid) || (sh1_offset_q == sh1_entry_offset && sh1_bytes_q == sh1_entry_bytes));
    assert(!(run && probe_q1_valid) || {sh1_slot_q, sh1_beat_q} == after_q2);
    assert(!(run && probe_q1_valid) || {1'b0, sh1_beat_q, 6'd0} < {1'b0, sh1_bytes_q});
    assert(!(run && probe_q1_valid) || probe_q1_strb == expected_q1);
    assert(!(run && probe_q1_valid) || probe_q1_offset == sh1_offset_q);
    assert(!(run && probe_q1_valid) || probe_q1_last == is_last(sh1_beat_q, sh1_bytes_q));
    assert(!(run && probe_q2_valid) || live(sh2_slot_q, pend_head_q, pend_count_q));
    assert(!(run && probe_q2_valid) || (sh2_offset_q == sh2_entry_offset && sh2_bytes_q == sh2_entry_bytes));
    assert(!(run && probe_q2_valid) || {sh2_slot_q, sh2_beat_q} == after_carry);
    assert(!(run && probe_q2_valid) || {1'b0, sh2_beat_q, 6'd0} < {1'b0, sh2_bytes_q});
    assert(!(run && probe_q2_valid) || probe_q2_strb == expected_q2);
    assert(!(run && probe_q2_valid) || probe_q2_low == expected_low);
    assert(!(run && probe_q2_valid) || probe_q2_last == is_last(sh2_beat_q, sh2_bytes_q));

    // Block lengths within the source's range
    assert(!(run && src_active_q) || (src_bytes_q != 8'd0 && src_bytes_q <= MAX_BYTES));
    assert(!(run && probe_q0_valid) || (sh0_bytes_q != 8'd0 && sh0_bytes_q <= MAX_BYTES));
    assert(!(run && probe_q1_valid) || (sh1_bytes_q != 8'd0 && sh1_bytes_q <= MAX_BYTES));
    assert(!(run && probe_q2_valid) || (sh2_bytes_q != 8'd0 && sh2_bytes_q <= MAX_BYTES));
    assert(!(run && shc_any_q) || (shc_bytes_q != 8'd0 && shc_bytes_q <= MAX_BYTES));

    // Carry and flush
    assert(!(run && shc_any_q && !shc_open_q) || is_last(shc_beat_q, shc_bytes_q));
    assert(!run || probe_carry_strb == expected_carry);
    assert(!run || probe_flush == (shc_open_q && carry_flush));
    assert(!(run && shc_open_q) || shc_any_q);
    assert(!(run && shc_any_q) || {1'b0, shc_beat_q, 6'd0} < {1'b0, shc_bytes_q});
    assert(!(run && carry_live) || live(shc_slot_q, pend_head_q, pend_count_q));
    assert(!(run && carry_live) || (shc_offset_q == shc_entry_offset && shc_bytes_q == shc_entry_bytes));

    // Output beat and the accounting at the port
    assert(!run || wr_valid == probe_out_valid);
    assert(!(run && wr_valid) || {pend_head_q, out_beat_q} == {sho_slot_q, sho_beat_q});
    assert(!(run && wr_valid) || shc_any_q);
    assert(!(run && wr_valid && shc_open_q) || {sho_slot_q, sho_beat_q} == {shc_slot_q, shc_beat_q});
    assert(!(run && wr_valid && !shc_open_q) ||
           {sho_slot_q, sho_beat_q} == {shc_slot_q, shc_beat_q + 2'd1});
    assert(!(run && wr_valid) || live(shc_slot_q, pend_head_q, pend_count_q));
    assert(!(run && wr_valid) || (shc_offset_q == shc_entry_offset && shc_bytes_q == shc_entry_bytes));
    assert(!(run && !wr_valid) || {pend_head_q, out_beat_q} == out_next);
  end

endmodule
