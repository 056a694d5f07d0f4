// Handshake, ownership and byte-accounting assertions for mz_sor.
module mz_sor_checker #(
    parameter int NUM_ENGINES = 2,
    parameter int CBP_W = 464
) (
    input logic                         clk,
    input logic                         rst_n,
    // PORTS
    input logic [      NUM_ENGINES-1:0] mz_sor_so_valid_i,
    input logic [      NUM_ENGINES-1:0] mz_sor_so_ready_o,
    input logic [  NUM_ENGINES*512-1:0] mz_sor_so_data_i,
    input logic [   NUM_ENGINES*16-1:0] mz_sor_so_k_i,
    input logic [    NUM_ENGINES*7-1:0] mz_sor_so_count_i,
    input logic [      NUM_ENGINES-1:0] mz_sor_so_last_i,
    input logic [NUM_ENGINES*CBP_W-1:0] mz_sor_eng_prm_i,
    input logic [      NUM_ENGINES-1:0] mz_sor_done_o,
    input logic                         mz_sor_urgent_o,
    input logic                         mz_sor_wrreq_valid_o,
    input logic                         mz_sor_wrreq_ready_i,
    input logic [                 63:0] mz_sor_wrreq_addr_o,
    input logic [                 15:0] mz_sor_wrreq_beats_o,
    input logic [                  3:0] mz_sor_wrreq_id_o,
    input logic [                 15:0] mz_sor_wrreq_tag_o,
    input logic                         mz_sor_wr_valid_o,
    input logic                         mz_sor_wr_ready_i,
    input logic [                511:0] mz_sor_wr_data_o,
    input logic [                 63:0] mz_sor_wr_strb_o,
    input logic                         mz_sor_wrreq_issued_i,
    input logic                         mz_sor_idle_o,
    // INTERNALS
    input logic [                  1:0] buf_state0,
    input logic [                  1:0] buf_state1,
    input logic                         repeat_lap,
    input logic                         wrap_chunk,
    input logic                         flush,
    input logic                         gather_check,           // a chunk reaches the gather stage
    input logic                         gather_fill_ok,         // at the fill level predicted for it
    input logic                         gather_flush,
    input logic                         done_push,
    input logic                         done_push_ready
);

  `include "mz_defs.vh"

  // BLOCKS IN WALK ORDER
  // A block enters when its engine's first chunk is taken, with E and the address read from the
  // engine's parameters there. Requests, beats and done pulses then follow in that order.
  typedef struct {
    int unsigned     engine;
    int unsigned     e;
    int unsigned     qm;
    longint unsigned addr;
    int unsigned     job;
    bit              beats_done;  // every beat seen before the request was accepted
  } block_t;

  block_t          walked[$];  // request not yet accepted
  block_t          writing[$];  // request accepted, beats not all seen
  int unsigned     issuing[$];  // engines of requests accepted and not yet issued
  bit              in_walk[NUM_ENGINES];
  bit              holds[NUM_ENGINES];  // first chunk taken, done not yet seen
  int unsigned     next_k[NUM_ENGINES];
  int              owner;
  int unsigned     beat_index;
  logic [63:0]     expected_strb;
  bit              beat_in_block;
  bit              request_matches;
  bit              done_expected;
  int unsigned     done_engine;
  longint unsigned cycle;
  bit              waiting[NUM_ENGINES];  // readout offered, first chunk not yet taken
  longint unsigned wait_since[NUM_ENGINES];
  bit              zero_ahead_q;  // a queue-0 block taken before an older waiting readout

  function automatic logic [63:0] window(input longint unsigned addr, input int unsigned bytes,
                                         input int unsigned beat);
    logic [63:0] strb;
    longint unsigned offset = addr % 64;
    for (int lane = 0; lane < 64; lane++) begin
      longint unsigned position = 64 * beat + lane;
      strb[lane] = (position >= offset) && (position < offset + bytes);
    end
    return strb;
  endfunction

  // The first write beats of a block may come before its request is accepted.
  function automatic int beat_head();
    if (writing.size() != 0) return 0;
    foreach (walked[i]) if (!walked[i].beats_done) return i + 1;
    return -1;
  endfunction

  always_comb begin
    int which;
    which = beat_head();
    beat_in_block = (which >= 0);
    expected_strb = '0;
    if (which == 0) expected_strb = window(writing[0].addr, writing[0].e, beat_index);
    else if (which > 0) expected_strb = window(walked[which-1].addr, walked[which-1].e, beat_index);
    request_matches = 1'b0;
    if (walked.size() != 0) begin
      request_matches = (mz_sor_wrreq_addr_o == {walked[0].addr[63:6], 6'd0}) &&
          (mz_sor_wrreq_beats_o == 16'((walked[0].addr % 64 + walked[0].e + 63) / 64)) &&
          (mz_sor_wrreq_id_o == {1'b0, 3'(walked[0].job >> 3)}) && (mz_sor_wrreq_tag_o == {10'd0, 6'(walked[0].job)});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked.delete();
      writing.delete();
      issuing.delete();
      for (int eng = 0; eng < NUM_ENGINES; eng++) begin
        in_walk[eng] <= 1'b0;
        holds[eng]   <= 1'b0;
        next_k[eng]  <= 0;
      end
      owner         <= -1;
      beat_index    <= 0;
      done_expected <= 1'b0;
      done_engine   <= 0;
      cycle         <= 0;
      zero_ahead_q  <= 1'b0;
      for (int eng = 0; eng < NUM_ENGINES; eng++) begin
        waiting[eng]    <= 1'b0;
        wait_since[eng] <= 0;
      end
    end else begin
      // AGE OF WAITING READOUTS
      cycle        <= cycle + 1;
      zero_ahead_q <= 1'b0;
      for (int eng = 0; eng < NUM_ENGINES; eng++) begin
        if (mz_sor_so_valid_i[eng] && !in_walk[eng] && !waiting[eng]) begin
          waiting[eng]    <= 1'b1;
          wait_since[eng] <= cycle;
        end
        if (mz_sor_so_valid_i[eng] && mz_sor_so_ready_o[eng] && !in_walk[eng]) begin
          waiting[eng] <= 1'b0;
          if (mz_sor_eng_prm_i[eng*CBP_W+MZ_P_JOB+3+:3] == 3'd0) begin
            for (int other = 0; other < NUM_ENGINES; other++) begin
              if (other != eng && waiting[other] && mz_sor_so_valid_i[other] &&
                  (!waiting[eng] || wait_since[other] < wait_since[eng]))
                zero_ahead_q <= 1'b1;
            end
          end
        end
      end

      for (int eng = 0; eng < NUM_ENGINES; eng++) begin
        if (mz_sor_so_valid_i[eng] && mz_sor_so_ready_o[eng]) begin
          if (!in_walk[eng]) begin
            block_t block;
            block.engine = eng;
            block.e      = mz_sor_eng_prm_i[eng*CBP_W+MZ_P_E+:16];
            block.qm     = mz_sor_eng_prm_i[eng*CBP_W+MZ_P_QM+:4];
            block.addr   = mz_sor_eng_prm_i[eng*CBP_W+MZ_P_SOFT_ADDR+:64];
            block.job    = mz_sor_eng_prm_i[eng*CBP_W+MZ_P_JOB+:6];
            block.beats_done = 1'b0;
            walked.push_back(block);
            holds[eng] <= 1'b1;
            owner      <= eng;
          end
          in_walk[eng] <= !mz_sor_so_last_i[eng];
          next_k[eng]  <= mz_sor_so_last_i[eng] ? 0 : next_k[eng] + mz_sor_so_count_i[eng*7+:7];
          if (mz_sor_so_last_i[eng]) owner <= -1;
        end
        if (mz_sor_done_o[eng]) holds[eng] <= 1'b0;
      end
      if (mz_sor_wr_valid_o && mz_sor_wr_ready_i && beat_in_block) begin
        int     which;
        block_t head;
        which = beat_head();
        head = (which == 0) ? writing[0] : walked[which-1];
        if (64 * (beat_index + 1) >= head.addr % 64 + head.e) begin
          beat_index <= 0;
          if (which == 0) void'(writing.pop_front());
          else walked[which-1].beats_done = 1'b1;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
      if (mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0) begin
        if (!walked[0].beats_done) writing.push_back(walked[0]);
        issuing.push_back(walked[0].engine);
        void'(walked.pop_front());
      end
      done_expected <= mz_sor_wrreq_issued_i && issuing.size() != 0;
      if (mz_sor_wrreq_issued_i && issuing.size() != 0) begin
        done_engine <= issuing[0];
        void'(issuing.pop_front());
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> mz_sor_so_ready_o == '0 && !mz_sor_wrreq_valid_o && !mz_sor_wr_valid_o && mz_sor_done_o == '0)
  else mz_check_pkg::fail("sor: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({mz_sor_so_ready_o, mz_sor_wrreq_valid_o, mz_sor_wr_valid_o, mz_sor_done_o, mz_sor_urgent_o,
                   mz_sor_idle_o}))
  else mz_check_pkg::fail("sor: a_known_controls");

  // HANDSHAKES
  a_wrreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && !mz_sor_wrreq_ready_i |=> mz_sor_wrreq_valid_o &&
      $stable({mz_sor_wrreq_addr_o, mz_sor_wrreq_beats_o, mz_sor_wrreq_id_o, mz_sor_wrreq_tag_o}))
  else mz_check_pkg::fail("sor: a_wrreq_held");

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wr_valid_o && !mz_sor_wr_ready_i |=> mz_sor_wr_valid_o && $stable({mz_sor_wr_data_o, mz_sor_wr_strb_o}))
  else mz_check_pkg::fail("sor: a_wr_held");

  // The engines' own rules, which the walk relies on.
  for (genvar eng = 0; eng < NUM_ENGINES; eng++) begin : g_engine
    a_so_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_sor_so_valid_i[eng] && !mz_sor_so_ready_o[eng] |=> mz_sor_so_valid_i[eng] &&
        $stable({mz_sor_so_data_i[eng*512+:512], mz_sor_so_k_i[eng*16+:16], mz_sor_so_count_i[eng*7+:7],
                 mz_sor_so_last_i[eng]}))
    else mz_check_pkg::fail("sor: a_so_held");

    a_so_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_sor_so_valid_i[eng] |-> mz_sor_so_k_i[eng*16+:16] == 16'(next_k[eng]) &&
        mz_sor_so_count_i[eng*7+:7] != 7'd0 && mz_sor_so_count_i[eng*7+:7] <= 7'd64)
    else mz_check_pkg::fail("sor: a_so_in_order");

    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) mz_sor_done_o[eng] |-> holds[eng] && !in_walk[eng])
    else mz_check_pkg::fail("sor: a_done_once");

    a_done_for_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        mz_sor_done_o[eng] |-> done_expected && done_engine == eng)
    else mz_check_pkg::fail("sor: a_done_for_issued");
  end

  // OWNERSHIP
  a_one_engine_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mz_sor_so_ready_o))
  else mz_check_pkg::fail("sor: a_one_engine_ready");

  a_chunk_from_walked_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner >= 0 |-> (mz_sor_so_valid_i & mz_sor_so_ready_o & ~(NUM_ENGINES'(1) << owner)) == '0)
  else mz_check_pkg::fail("sor: a_chunk_from_walked_engine");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_expected |-> mz_sor_done_o != '0)
  else mz_check_pkg::fail("sor: a_done_expected");

  // BYTE ACCOUNTING
  // Each write beat strobes exactly the bytes of its block that fall in it, so every byte of the
  // block is written once and none outside [address, address + E).
  a_request_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) mz_sor_wrreq_valid_o |-> request_matches)
  else mz_check_pkg::fail("sor: a_request_of_block");

  a_beat_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) mz_sor_wr_valid_o |-> beat_in_block)
  else mz_check_pkg::fail("sor: a_beat_in_block");

  a_strb_exact :
  assert property (@(posedge clk) disable iff (!rst_n) mz_sor_wr_valid_o |-> mz_sor_wr_strb_o == expected_strb)
  else mz_check_pkg::fail("sor: a_strb_exact");

  a_strb_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wr_valid_o |-> mz_sor_wr_strb_o != '0 &&
      ((mz_sor_wr_strb_o + (mz_sor_wr_strb_o & -mz_sor_wr_strb_o)) & mz_sor_wr_strb_o) == '0)
  else mz_check_pkg::fail("sor: a_strb_contiguous");

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_push_ready)
  else mz_check_pkg::fail("sor: a_done_room");

  // The rotation of a chunk is chosen two stages ahead of the gather, from the lengths and cuts.
  a_gather_fill :
  assert property (@(posedge clk) disable iff (!rst_n) gather_check |-> gather_fill_ok)
  else mz_check_pkg::fail("sor: a_gather_fill");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_sor_idle_o |-> walked.size() == 0 && writing.size() == 0 && !mz_sor_wr_valid_o && !mz_sor_wrreq_valid_o)
  else mz_check_pkg::fail("sor: a_idle_empty");

  // COVER
  c_qm_1 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].qm == 1);
  c_qm_2 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].qm == 2);
  c_qm_4 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].qm == 4);
  c_qm_6 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].qm == 6);
  c_qm_8 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].qm == 8);
  c_repetition_lap : cover property (@(posedge clk) disable iff (!rst_n) repeat_lap);
  c_wrap_ncb : cover property (@(posedge clk) disable iff (!rst_n) wrap_chunk);
  c_unaligned_start : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].addr % 64 != 0);
  c_offset_63 : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && walked[0].addr % 64 == 63);
  c_zero_ahead : cover property (@(posedge clk) disable iff (!rst_n) zero_ahead_q);
  c_unaligned_end : cover property (@(posedge clk) disable iff (!rst_n)
      mz_sor_wrreq_valid_o && mz_sor_wrreq_ready_i && walked.size() != 0 && (walked[0].addr + walked[0].e) % 64 != 0);
  c_readout_stall : cover property (@(posedge clk) disable iff (!rst_n) (mz_sor_so_valid_i & ~mz_sor_so_ready_o) != '0);
  c_both_buffers_busy : cover property (@(posedge clk) disable iff (!rst_n)
      buf_state0 != 2'd0 && buf_state1 != 2'd0);
  c_urgent : cover property (@(posedge clk) disable iff (!rst_n) mz_sor_urgent_o);
  c_flush_beat : cover property (@(posedge clk) disable iff (!rst_n) flush && mz_sor_wr_valid_o);
  c_gather_flush : cover property (@(posedge clk) disable iff (!rst_n) gather_flush);

endmodule

bind mz_sor mz_sor_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .CBP_W      (CBP_W)
) u_sor_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mz_sor_so_valid_i    (mz_sor_so_valid_i),
    .mz_sor_so_ready_o    (mz_sor_so_ready_o),
    .mz_sor_so_data_i     (mz_sor_so_data_i),
    .mz_sor_so_k_i        (mz_sor_so_k_i),
    .mz_sor_so_count_i    (mz_sor_so_count_i),
    .mz_sor_so_last_i     (mz_sor_so_last_i),
    .mz_sor_eng_prm_i     (mz_sor_eng_prm_i),
    .mz_sor_done_o        (mz_sor_done_o),
    .mz_sor_urgent_o      (mz_sor_urgent_o),
    .mz_sor_wrreq_valid_o (mz_sor_wrreq_valid_o),
    .mz_sor_wrreq_ready_i (mz_sor_wrreq_ready_i),
    .mz_sor_wrreq_addr_o  (mz_sor_wrreq_addr_o),
    .mz_sor_wrreq_beats_o (mz_sor_wrreq_beats_o),
    .mz_sor_wrreq_id_o    (mz_sor_wrreq_id_o),
    .mz_sor_wrreq_tag_o   (mz_sor_wrreq_tag_o),
    .mz_sor_wr_valid_o    (mz_sor_wr_valid_o),
    .mz_sor_wr_ready_i    (mz_sor_wr_ready_i),
    .mz_sor_wr_data_o     (mz_sor_wr_data_o),
    .mz_sor_wr_strb_o     (mz_sor_wr_strb_o),
    .mz_sor_wrreq_issued_i(mz_sor_wrreq_issued_i),
    .mz_sor_idle_o        (mz_sor_idle_o),
    .buf_state0           (buf_state_q[0]),
    .buf_state1           (buf_state_q[1]),
    .repeat_lap           (u_walk.c1_valid_q && u_walk.c1_more),
    .wrap_chunk           (u_walk.c0_move && (u_walk.c0_k_q < u_walk.k0_q) && (u_walk.c0_len != 7'd0)),
    .flush                (u_pack.flush_q),
    .gather_check         (u_walk.b2_valid_q && !u_walk.gather_alone),
    .gather_fill_ok       (u_walk.b2_fill_q == u_walk.run_len_q),
    .gather_flush         (u_walk.flush_q),
    .done_push            (req_fire),
    .done_push_ready      (done_push_ready)
);
