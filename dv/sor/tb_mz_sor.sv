// Testbench of mz_sor against a reference of bit selection, interleaving and byte placement.
module tb_mz_sor;

  `include "mz_defs.vh"

  localparam int ENGINES = 3;
  localparam int CBP_W = MZ_CBP_W;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RATE_OVERHEAD = 40;
  localparam int WALK_OVERHEAD = 16;  // choice, setup, gather and lap pipelines, request  // walk setup, pipelines and the hand-over between blocks
  localparam int CHOICE_CYCLES = 5;  // choice to first chunk, with a cycle to spare

  // BLOCKS
  class block_c;
    int unsigned     id;
    int unsigned     eng;
    bit              bg;  // 1 for BG1
    int unsigned     zc;
    int unsigned     kp;
    int unsigned     k;
    int unsigned     ncb;
    int unsigned     e;
    int unsigned     qm;
    int unsigned     rv;
    int unsigned     k0;
    int unsigned     job;
    longint unsigned addr;
    int unsigned     hold;  // cycles between done and the next block
    bit              eager;  // first chunk offered without a gap
    byte unsigned    values[];
    byte unsigned    expected[];
    int unsigned     written;
    bit              finished;
    longint unsigned first_chunk;
    longint unsigned last_chunk;
    longint unsigned request_cycle;  // write request raised, two cycles after the walk ends
    longint unsigned first_beat;
    longint unsigned last_beat;
  endclass

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [      ENGINES-1:0] so_valid;
  wire  [      ENGINES-1:0] so_ready;
  logic [  ENGINES*512-1:0] so_data;
  logic [   ENGINES*16-1:0] so_k;
  logic [    ENGINES*7-1:0] so_count;
  logic [      ENGINES-1:0] so_last;
  logic [ENGINES*CBP_W-1:0] eng_prm;
  wire  [      ENGINES-1:0] done;
  wire                      urgent;
  wire                      wrreq_valid;
  logic                     wrreq_ready;
  wire  [             63:0] wrreq_addr;
  wire  [             15:0] wrreq_beats;
  wire  [              3:0] wrreq_id;
  wire  [             15:0] wrreq_tag;
  wire                      wr_valid;
  logic                     wr_ready;
  wire  [            511:0] wr_data;
  wire  [             63:0] wr_strb;
  logic                     wrreq_issued;
  wire                      idle;

  mz_sor #(
      .NUM_ENGINES(ENGINES),
      .CBP_W      (CBP_W)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_sor_so_valid_i    (so_valid),
      .mz_sor_so_ready_o    (so_ready),
      .mz_sor_so_data_i     (so_data),
      .mz_sor_so_k_i        (so_k),
      .mz_sor_so_count_i    (so_count),
      .mz_sor_so_last_i     (so_last),
      .mz_sor_eng_prm_i     (eng_prm),
      .mz_sor_done_o        (done),
      .mz_sor_urgent_o      (urgent),
      .mz_sor_wrreq_valid_o (wrreq_valid),
      .mz_sor_wrreq_ready_i (wrreq_ready),
      .mz_sor_wrreq_addr_o  (wrreq_addr),
      .mz_sor_wrreq_beats_o (wrreq_beats),
      .mz_sor_wrreq_id_o    (wrreq_id),
      .mz_sor_wrreq_tag_o   (wrreq_tag),
      .mz_sor_wr_valid_o    (wr_valid),
      .mz_sor_wr_ready_i    (wr_ready),
      .mz_sor_wr_data_o     (wr_data),
      .mz_sor_wr_strb_o     (wr_strb),
      .mz_sor_wrreq_issued_i(wrreq_issued),
      .mz_sor_idle_o        (idle)
  );

  // SETTINGS
  string test_name;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned stall_pct = 30;  // engine gaps between chunks
  int unsigned wrreq_pct = 70;  // wrreq_ready high
  int unsigned wr_pct = 80;  // wr_ready high
  int unsigned issue_delay = 8;  // most cycles from acceptance to the issued pulse
  bit rate_check = 0;

  function automatic void fail(input string message);
    errors++;
    $error("tb_mz_sor: %s", message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE
  // Bit selection from k0 over the circular buffer without the filler range, then the Qm
  // interleaver f(i + j Qm) = e(i E/Qm + j), one byte per LLR.
  function automatic void reference(block_c b);
    int unsigned fill_start = (b.kp > 2 * b.zc) ? b.kp - 2 * b.zc : 0;
    int unsigned fill_end = b.k - 2 * b.zc;
    int unsigned row_len = b.e / b.qm;
    int unsigned pos = b.k0;
    int unsigned t = 0;
    int unsigned steps = 0;
    byte unsigned e_seq[] = new[b.e];
    while (t < b.e) begin
      if (!(pos >= fill_start && pos < fill_end)) begin
        e_seq[t] = b.values[pos];
        t++;
      end
      pos = (pos + 1 == b.ncb) ? 0 : pos + 1;
      steps++;
      if (steps > 64 * b.e + b.ncb) $fatal(1, "tb_mz_sor: block %0d has no non-filler position", b.id);
    end
    b.expected = new[b.e];
    for (int i = 0; i < b.qm; i++)
      for (int j = 0; j < row_len; j++) b.expected[i+j*b.qm] = e_seq[i*row_len+j];
  endfunction

  // PARAMETERS
  int unsigned zc_set[$] = '{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26,
                             28, 30, 32, 36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112,
                             120, 128, 144, 160, 176, 192, 208, 224, 240, 256, 288, 320, 352, 384};
  int unsigned qm_set[$] = '{1, 2, 4, 6, 8};
  longint unsigned next_addr = 64'h0000_0001_0000_0000;
  int unsigned next_id = 0;
  block_c blocks[$];

  function automatic int unsigned k0_of(bit bg, int unsigned rv, int unsigned ncb, int unsigned zc);
    int unsigned n = bg ? 66 * zc : 50 * zc;
    int unsigned a;
    case (rv)
      0: return 0;
      1: a = bg ? 17 : 13;
      2: a = bg ? 33 : 25;
      default: a = bg ? 56 : 43;
    endcase
    return ((a * ncb) / n) * zc;
  endfunction

  // A block with the given fields, or random ones where a field is 0 (bg 2 for random). The
  // address gap puts each block at its own offset modulo 64.
  function automatic block_c make_block(int unsigned eng, int bg, int unsigned zc, int unsigned qm,
                                        int unsigned rv, int unsigned ncb, int unsigned e,
                                        int unsigned filler, int unsigned queue);
    block_c b = new();
    int unsigned n;
    int unsigned non_filler;
    b.id  = next_id++;
    b.eng = eng;
    b.bg  = (bg == 2) ? $urandom_range(1) : bg;
    b.zc  = (zc != 0) ? zc : zc_set[$urandom_range(zc_set.size()-1)];
    b.k   = b.bg ? 22 * b.zc : 10 * b.zc;
    n     = b.bg ? 66 * b.zc : 50 * b.zc;
    b.kp  = b.k - ((filler != 0) ? filler : $urandom_range(b.k / 4));
    b.ncb = (ncb != 0) ? ncb : ($urandom_range(2) == 0) ? $urandom_range(n, b.k) : n;
    if (b.ncb > n) b.ncb = n;
    b.qm  = (qm != 0) ? qm : qm_set[$urandom_range(4)];
    b.rv  = (rv != 4) ? rv : $urandom_range(3);
    b.k0  = k0_of(b.bg, b.rv, b.ncb, b.zc);
    non_filler = b.ncb;
    begin
      int unsigned fs = (b.kp > 2 * b.zc) ? b.kp - 2 * b.zc : 0;
      int unsigned fe = b.k - 2 * b.zc;
      if (fs < b.ncb) non_filler = b.ncb - (((fe < b.ncb) ? fe : b.ncb) - fs);
    end
    b.e = (e != 0) ? e : $urandom_range(non_filler + non_filler / 4, 1);
    if (b.e > 32768) b.e = 32768;
    b.e = b.e - b.e % b.qm;
    if (b.e == 0) b.e = b.qm;
    b.job  = {queue[2:0], 3'(b.id)};
    b.addr = next_addr + $urandom_range(63);
    next_addr = (b.addr + b.e + 64 + $urandom_range(200)) & ~64'd63;
    b.hold = $urandom_range(12);
    b.values = new[b.ncb];
    foreach (b.values[i]) b.values[i] = $urandom_range(255);
    reference(b);
    blocks.push_back(b);
    return b;
  endfunction

  // Moves a block to the given byte offset within its beat, with the next block placed past it
  function automatic void place(block_c b, int unsigned offset);
    b.addr = (b.addr & ~64'd63) + offset;
    if (next_addr < ((b.addr + b.e + 64) & ~64'd63)) next_addr = (b.addr + b.e + 64) & ~64'd63;
  endfunction

  function automatic logic [CBP_W-1:0] pack(block_c b);
    logic [CBP_W-1:0] prm = '0;
    for (int i = 0; i < CBP_W; i++) prm[i] = $urandom_range(1);
    prm[MZ_P_E+:16] = b.e;
    prm[MZ_P_K0+:16] = b.k0;
    prm[MZ_P_NCB+:16] = b.ncb;
    prm[MZ_P_ZC+:9] = b.zc;
    prm[MZ_P_BG] = !b.bg;
    prm[MZ_P_QM+:4] = b.qm;
    prm[MZ_P_KP+:16] = b.kp;
    prm[MZ_P_K+:16] = b.k;
    prm[MZ_P_JOB+:6] = b.job;
    prm[MZ_P_SOFT_EN] = 1'b1;
    prm[MZ_P_SOFT_ADDR+:64] = b.addr;
    return prm;
  endfunction

  // ENGINE READOUTS
  block_c          plan        [ENGINES][$];
  block_c          current     [ENGINES];
  bit              holding     [ENGINES];  // first chunk taken, done not seen
  bit              taken       [ENGINES];
  longint unsigned valid_since [ENGINES];
  block_c          taken_order [$];
  int unsigned     blocks_done = 0;
  int unsigned     stalls_seen = 0;

  task automatic drive_engine(int unsigned eng);
    forever begin
      block_c b;
      int unsigned pos;
      // The step past the edge lets a readout start in the cycle in which reset ends.
      do begin
        @(posedge clk);
        #1;
      end while (plan[eng].size() == 0 || !rst_n);
      b = plan[eng].pop_front();
      current[eng] = b;
      eng_prm[eng*CBP_W+:CBP_W] <= pack(b);
      taken[eng] = 0;
      pos = 0;
      while (pos < b.ncb && rst_n) begin
        int unsigned column_end = (pos / b.zc + 1) * b.zc;
        int unsigned room = ((column_end < b.ncb) ? column_end : b.ncb) - pos;
        int unsigned count = (room > 64) ? 64 : room;
        if ($urandom_range(3) == 0 && !rate_check) count = $urandom_range(count, 1);
        // A gap drops valid. Valid is never set low and high again in one time step, which not
        // every simulator resolves to the later assignment for a bit of a vector.
        if (!(b.eager && pos == 0)) begin
          while ($urandom_range(99) < stall_pct) begin
            so_valid[eng] <= 1'b0;
            @(posedge clk);
            #1;
          end
        end
        so_valid[eng] <= 1'b1;
        so_k[eng*16+:16] <= pos;
        so_count[eng*7+:7] <= count;
        so_last[eng] <= (pos + count == b.ncb);
        for (int lane = 0; lane < 64; lane++)
          so_data[eng*512+lane*8+:8] <= (lane < count) ? b.values[pos+lane] : 8'($urandom);
        // The handshake is read at the falling edge, where every simulator agrees on it.
        begin
          bit accepted;
          do begin
            @(negedge clk);
            accepted = so_ready[eng] && rst_n;
            @(posedge clk);
            #1;
          end while (!accepted && rst_n);
        end
        if (!rst_n) break;
        pos += count;
      end
      so_valid[eng] <= 1'b0;
      // The parameters stay until the result is taken, some cycles after done.
      while (holding[eng] && rst_n) @(posedge clk);
      repeat (b.hold) @(posedge clk);
      current[eng] = null;
    end
  endtask

  // CHOICE ORDER AND URGENT
  // A block is taken when its first chunk is accepted. It must be a queue-0 block if any waits,
  // and otherwise the one whose readout became valid first.
  int unsigned urgent_gap = 0;
  int unsigned urgent_extra = 0;
  bit          urgent_seen = 0;
  int unsigned zero_ahead_seen = 0;  // queue-0 blocks taken ahead of an older readout

  always @(posedge clk) begin
    if (rst_n) begin
      bit any_q0;
      any_q0 = 0;
      for (int eng = 0; eng < ENGINES; eng++) begin
        if (current[eng] != null && current[eng].job[5:3] == 0 &&
            ((so_valid[eng] && !taken[eng]) || holding[eng]))
          any_q0 = 1;
        if (so_valid[eng] && !so_ready[eng]) stalls_seen++;
        if (so_valid[eng] && so_ready[eng] && so_last[eng] && current[eng] != null)
          current[eng].last_chunk = cycle;
      end
      for (int eng = 0; eng < ENGINES; eng++) begin
        if (so_valid[eng] && so_ready[eng] && !taken[eng]) begin
          block_c b;
          b = current[eng];
          taken[eng] = 1;
          holding[eng] = 1;
          taken_order.push_back(b);
          b.first_chunk = cycle;
          // SOR chose the block four cycles before its first chunk, so only readouts valid by
          // then are compared.
          for (int other = 0; other < ENGINES; other++) begin
            if (other != eng && so_valid[other] && !taken[other] && current[other] != null &&
                valid_since[other] + CHOICE_CYCLES <= cycle) begin
              if (current[other].job[5:3] == 0 && b.job[5:3] != 0)
                fail($sformatf("block %0d of queue %0d taken while block %0d of queue 0 waits",
                               b.id, b.job[5:3], current[other].id));
              if ((current[other].job[5:3] == 0) == (b.job[5:3] == 0) &&
                  valid_since[other] < valid_since[eng])
                fail($sformatf("block %0d taken ahead of block %0d, which became valid earlier",
                               b.id, current[other].id));
              if (b.job[5:3] == 0 && current[other].job[5:3] != 0 && valid_since[other] < valid_since[eng])
                zero_ahead_seen++;
            end
          end
        end
      end
      // urgent stays from a queue-0 block's first chunk offered until its done, give or take the
      // cycle in which either is seen.
      if (any_q0 && !urgent) urgent_gap++;
      else urgent_gap = 0;
      if (!any_q0 && urgent) urgent_extra++;
      else urgent_extra = 0;
      if (urgent_gap > 4) fail("a queue-0 block waits or drains without urgent");
      if (urgent_extra > 1) fail("urgent without a queue-0 block offered and not done");
      if (urgent) urgent_seen = 1;
    end
  end

  always @(posedge clk) begin
    for (int eng = 0; eng < ENGINES; eng++)
      if (!(so_valid[eng] && !taken[eng])) valid_since[eng] <= cycle + 1;
  end

  // DONE
  // Done comes once per block, for the engine that holds it, after its request was issued.
  int unsigned issued_count = 0;
  int unsigned done_count = 0;
  block_c      issued_blocks[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int eng = 0; eng < ENGINES; eng++) begin
        if (done[eng]) begin
          done_count++;
          if (!holding[eng]) fail($sformatf("done for engine %0d, which holds no block", eng));
          if (issued_blocks.size() == 0) fail($sformatf("done for engine %0d before any issue", eng));
          else if (issued_blocks.pop_front() != current[eng])
            fail($sformatf("done for engine %0d is not for its block's issued request", eng));
          holding[eng] = 0;
          if (current[eng] != null) blocks_done++;
        end
      end
      if (done_count > issued_count) fail("more done pulses than issued requests");
    end
  end

  // DMA WRITE CLIENT
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     id;
    int unsigned     tag;
    block_c          blk;
  } request_t;

  request_t        requests[$];
  int unsigned     requests_raised = 0;
  bit              wrreq_valid_d = 0;
  block_c          requests_issued[$];  // accepted, issued pulse still to come
  longint unsigned issue_at[$];
  logic [575:0]    beats_in[$];
  longint unsigned beat_cycles[$];
  int unsigned     beat_index = 0;
  int unsigned     requests_seen = 0;
  int unsigned     bytes_checked = 0;
  bit              written[longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      wrreq_ready  <= 1'b0;
      wr_ready     <= 1'b0;
      wrreq_issued <= 1'b0;
    end else begin
      wrreq_ready <= ($urandom_range(99) < wrreq_pct);
      wr_ready    <= ($urandom_range(99) < wr_pct);
      wrreq_issued <= 1'b0;
      wrreq_valid_d <= wrreq_valid;
      if (wrreq_valid && !wrreq_valid_d) begin
        if (requests_raised < taken_order.size()) taken_order[requests_raised].request_cycle = cycle;
        requests_raised++;
      end
      if (wrreq_valid && wrreq_ready) begin
        request_t request;
        request.addr  = wrreq_addr;
        request.beats = wrreq_beats;
        request.id    = wrreq_id;
        request.tag   = wrreq_tag;
        if (requests_seen >= taken_order.size()) begin
          fail("write request with no block taken");
          request.blk = null;
        end else begin
          request.blk = taken_order[requests_seen];
        end
        requests_seen++;
        requests.push_back(request);
        requests_issued.push_back(request.blk);
        issue_at.push_back(cycle + 1 + $urandom_range(issue_delay));
        if (request.blk != null) begin
          block_c b;
          b = request.blk;
          if (request.addr != (b.addr & ~64'd63))
            fail($sformatf("block %0d: request address %h for soft address %h", b.id, request.addr, b.addr));
          if (request.beats != (b.addr % 64 + b.e + 63) / 64)
            fail($sformatf("block %0d: %0d beats requested for E = %0d at offset %0d", b.id,
                           request.beats, b.e, b.addr % 64));
          if (request.id != b.job[5:3]) fail($sformatf("block %0d: write ID %0d", b.id, request.id));
          if (request.tag != b.job) fail($sformatf("block %0d: tag %h", b.id, request.tag));
        end
      end
      if (issue_at.size() != 0 && issue_at[0] <= cycle && $urandom_range(1)) begin
        wrreq_issued <= 1'b1;
        issued_blocks.push_back(requests_issued.pop_front());
        issued_count++;
        void'(issue_at.pop_front());
      end
      if (wr_valid && wr_ready) begin
        beats_in.push_back({wr_strb, wr_data});
        beat_cycles.push_back(cycle);
      end
      check_beats();
    end
  end

  // Beats follow their requests in order, and a beat may come before its request is accepted.
  task automatic check_beats();
    while (beats_in.size() != 0 && requests.size() != 0) begin
      request_t request = requests[0];
      logic [575:0] beat = beats_in.pop_front();
      longint unsigned beat_cycle = beat_cycles.pop_front();
      block_c b = request.blk;
      if (b != null && beat_index == 0) b.first_beat = beat_cycle;
      if (b != null) b.last_beat = beat_cycle;
      for (int lane = 0; lane < 64; lane++) begin
        if (beat[512+lane]) begin
          longint unsigned byte_addr = request.addr + 64 * beat_index + lane;
          if (b == null) continue;
          if (byte_addr < b.addr || byte_addr >= b.addr + b.e) begin
            fail($sformatf("block %0d: byte %h strobed outside [%h, %h)", b.id, byte_addr, b.addr,
                           b.addr + b.e));
          end else begin
            if (written.exists(byte_addr))
              fail($sformatf("block %0d: byte %h written twice", b.id, byte_addr));
            written[byte_addr] = 1;
            b.written++;
            bytes_checked++;
            if (beat[lane*8+:8] !== b.expected[byte_addr-b.addr])
              fail($sformatf("block %0d: byte %0d is %h, expected %h", b.id, byte_addr - b.addr,
                             beat[lane*8+:8], b.expected[byte_addr-b.addr]));
          end
        end
      end
      beat_index++;
      if (beat_index == request.beats) begin
        beat_index = 0;
        void'(requests.pop_front());
        if (b != null) begin
          b.finished = 1;
          if (b.written != b.e)
            fail($sformatf("block %0d: %0d of %0d bytes written", b.id, b.written, b.e));
        end
      end
    end
  endtask

  // RESET
  // The engines and the DMA model are reset with the unit, as at the top level.
  task automatic apply_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int eng = 0; eng < ENGINES; eng++) begin
      plan[eng].delete();
      holding[eng] = 0;
      taken[eng] = 0;
      if (current[eng] != null) current[eng].finished = 1;
    end
    foreach (taken_order[i]) taken_order[i].finished = 1;
    taken_order.delete();
    requests.delete();
    issue_at.delete();
    requests_issued.delete();
    issued_blocks.delete();
    beats_in.delete();
    beat_cycles.delete();
    beat_index = 0;
    requests_seen = 0;
    requests_raised = 0;
    wrreq_valid_d = 0;
    issued_count = 0;
    done_count = 0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic int unsigned unfinished();
    int unsigned count = 0;
    foreach (blocks[i]) if (!blocks[i].finished) count++;
    return count;
  endfunction

  task automatic wait_all();
    while (unfinished() != 0 || done_count != issued_count || !idle ||
           (plan[0].size() + plan[1].size() + plan[2].size()) != 0)
      @(posedge clk);
    for (int eng = 0; eng < ENGINES; eng++) while (current[eng] != null) @(posedge clk);
  endtask

  // CASES
  task automatic case_qm_rv();
    for (int q = 0; q < 5; q++)
      for (int rv = 0; rv < 4; rv++)
        plan[(q + rv) % ENGINES].push_back(make_block((q + rv) % ENGINES, 2, 0, qm_set[q], rv, 0, 0, 0, 1 + rv));
  endtask

  task automatic case_lbrm();
    // Limited Ncb, not a multiple of Zc or 64, with rv 3 wrapping the circular buffer
    plan[0].push_back(make_block(0, 1, 208, 6, 3, 10000, 9000, 0, 1));
    plan[1].push_back(make_block(1, 0, 64, 2, 2, 1900, 1500, 40, 2));
    plan[2].push_back(make_block(2, 1, 13, 4, 3, 700, 700, 0, 3));
  endtask

  task automatic case_repeat();
    // E above the non-filler length, so every position is sent in two or more laps
    plan[0].push_back(make_block(0, 0, 8, 2, 1, 300, 1000, 20, 1));
    plan[1].push_back(make_block(1, 1, 16, 8, 2, 0, 3000, 0, 2));
  endtask

  task automatic case_zc2();
    plan[0].push_back(make_block(0, 1, 2, 2, 0, 0, 200, 10, 1));
    plan[1].push_back(make_block(1, 0, 2, 4, 2, 0, 120, 6, 2));
    plan[2].push_back(make_block(2, 1, 2, 1, 3, 0, 130, 39, 3));
  endtask

  task automatic case_e_max();
    plan[0].push_back(make_block(0, 1, 384, 8, 2, 0, 32768, 0, 1));
  endtask

  task automatic case_two_engines();
    // Short blocks back to back on two engines, so walks overlap drains
    for (int i = 0; i < 8; i++) begin
      plan[0].push_back(make_block(0, 0, 16, 0, 4, 0, 0, 0, 1 + i % 7));
      plan[1].push_back(make_block(1, 0, 20, 0, 4, 0, 0, 0, 1 + (i + 3) % 7));
    end
  endtask

  task automatic case_urgent();
    // Engine 0 holds SOR with a long queue-1 walk. Engine 1's queue-2 readout becomes valid
    // first, then engine 2's queue-0 readout, which must be taken next.
    plan[0].push_back(make_block(0, 1, 384, 2, 0, 0, 20000, 0, 1));
    fork
      begin
        repeat (60) @(posedge clk);
        plan[1].push_back(make_block(1, 0, 32, 4, 1, 0, 1200, 0, 2));
        repeat (40) @(posedge clk);
        plan[2].push_back(make_block(2, 0, 24, 2, 2, 0, 900, 0, 0));
      end
    join_none
  endtask

  task automatic case_offset_63();
    // Blocks that start at the last byte of a beat, one with an odd E and Qm = 1
    block_c b;
    b = make_block(0, 1, 16, 1, 0, 0, 301, 0, 1);
    place(b, 63);
    plan[0].push_back(b);
    b = make_block(0, 0, 24, 4, 2, 0, 640, 0, 2);
    place(b, 63);
    plan[0].push_back(b);
  endtask

  task automatic case_same_arrival();
    // Engine 0 is served alone, then engines 0 and 1 offer their first chunks in the same cycle
    // while SOR is idle.
    block_c b;
    plan[0].push_back(make_block(0, 1, 16, 2, 0, 0, 600, 0, 1));
    wait_all();
    b = make_block(0, 0, 24, 4, 2, 0, 640, 0, 2);
    b.eager = 1;
    plan[0].push_back(b);
    b = make_block(1, 1, 16, 1, 0, 0, 301, 0, 3);
    b.eager = 1;
    plan[1].push_back(b);
  endtask

  task automatic case_random(int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned eng = $urandom_range(ENGINES - 1);
      plan[eng].push_back(make_block(eng, 2, (i % 3 == 0) ? 0 : $urandom_range(2, 40), 0, 4, 0, 0,
                                     0, $urandom_range(7)));
    end
  endtask

  // Full-rate blocks of BG1 Zc = 384 on two engines, with every ready high, then Zc = 2 with
  // E = 32,768, whose walk is mostly laps
  task automatic case_rate();
    rate_check = 1;
    plan[0].push_back(make_block(0, 1, 384, 8, 0, 0, 25344, 0, 1));
    plan[1].push_back(make_block(1, 1, 384, 2, 2, 0, 32768, 0, 2));
    wait_all();
    plan[2].push_back(make_block(2, 1, 2, 2, 2, 0, 32768, 6, 3));
  endtask

  // A lap of the circular buffer is at most three stretches of positions (from k0 to the filler,
  // from the filler to Ncb, and from 0 to k0), each walked as runs of up to 64, so a block takes
  // about E/64 plus three cycles a lap. Chunks inside the filler cost a cycle each, and the
  // chunks of the first pass bound the walk from below.
  function automatic longint unsigned walk_budget(block_c b);
    int unsigned fs = (b.kp > 2 * b.zc) ? b.kp - 2 * b.zc : 0;
    int unsigned fe = b.k - 2 * b.zc;
    int unsigned fe_clip = (fe < b.ncb) ? fe : b.ncb;
    int unsigned filler = (fs < b.ncb) ? fe_clip - fs : 0;
    int unsigned non_filler = b.ncb - filler;
    int unsigned laps = (b.e + non_filler - 1) / non_filler;
    int unsigned chunk = (b.zc >= 64) ? 64 : b.zc;
    int unsigned chunks = (b.ncb + chunk - 1) / chunk;
    int unsigned runs = (b.e + 63) / 64 + 3 * laps + (filler + chunk - 1) / chunk;
    return ((chunks > runs) ? chunks : runs) + WALK_OVERHEAD;
  endfunction

  task automatic check_rate();
    block_c first = blocks[0];
    block_c second = blocks[1];
    foreach (blocks[i]) begin
      block_c b = blocks[i];
      longint unsigned walk = b.request_cycle - b.first_chunk + 1;
      longint unsigned drain = b.last_beat - b.first_beat + 1;
      longint unsigned beats = (b.addr % 64 + b.e + 63) / 64;
      $display("rate: block %0d, E = %0d, walk %0d cycles (budget %0d), drain %0d cycles for %0d beats",
               b.id, b.e, walk, walk_budget(b), drain, beats);
      if (walk > walk_budget(b)) fail($sformatf("block %0d: walk of %0d cycles", b.id, walk));
      if (drain > beats + 2) fail($sformatf("block %0d: drain of %0d cycles for %0d beats", b.id, drain, beats));
    end
    // The second walk runs under the first drain, so the pair takes the first walk, the longer of
    // the first drain and the second walk, and the second drain.
    begin
      longint unsigned total = second.last_beat - first.first_chunk + 1;
      longint unsigned first_drain = (first.addr % 64 + first.e + 63) / 64;
      longint unsigned second_walk = walk_budget(second);
      longint unsigned budget = walk_budget(first) +
          ((first_drain > second_walk) ? first_drain : second_walk) +
          (second.addr % 64 + second.e + 63) / 64 + RATE_OVERHEAD;
      $display("rate: two blocks in %0d cycles (budget %0d)", total, budget);
      if (total > budget) fail($sformatf("two blocks took %0d cycles", total));
    end
  endtask

  task automatic case_reset_mid();
    // Reset while the first block drains, then a readout offered in the first cycle after reset
    plan[0].push_back(make_block(0, 1, 96, 4, 1, 0, 9000, 0, 1));
    while (!(wr_valid && rst_n)) @(posedge clk);
    repeat (10) @(posedge clk);
    apply_reset(3);
    plan[1].push_back(make_block(1, 0, 40, 6, 2, 0, 2400, 0, 0));
    plan[2].push_back(make_block(2, 1, 12, 8, 3, 0, 800, 0, 3));
    plan[1][0].eager = 1;
    @(posedge clk);
    if (!so_valid[1]) fail("no readout offered in the first cycle after reset");
  endtask

  // RUN
  for (genvar eng = 0; eng < ENGINES; eng++) begin : g_engine
    initial begin
      wait (rst_n === 1'b1);
      drive_engine(eng);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("wrreq=%d", wrreq_pct));
    void'($value$plusargs("wr=%d", wr_pct));

    rst_n    = 1'b0;
    so_valid = '0;
    so_data  = '0;
    so_k     = '0;
    so_count = '0;
    so_last  = '0;
    eng_prm  = '0;
    for (int eng = 0; eng < ENGINES; eng++) begin
      holding[eng] = 0;
      taken[eng] = 0;
      current[eng] = null;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      begin
        case (test_name)
          "qm_rv": case_qm_rv();
          "lbrm": case_lbrm();
          "repeat": case_repeat();
          "zc2": case_zc2();
          "e_max": case_e_max();
          "two_engines": case_two_engines();
          "urgent": case_urgent();
          "offset_63": case_offset_63();
          "same_arrival": case_same_arrival();
          "reset_mid": case_reset_mid();
          "rate": case_rate();
          "directed": begin
            case_qm_rv();
            case_lbrm();
            case_repeat();
            case_zc2();
            case_two_engines();
            wait_all();
            case_urgent();
            wait_all();
            case_offset_63();
            wait_all();
            case_e_max();
          end
          "random": case_random(40);
          default: $fatal(1, "tb_mz_sor: unknown test %s", test_name);
        endcase
        wait_all();
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_sor: watchdog after %0d cycles, %0d blocks unfinished", WATCHDOG_CYCLES,
               unfinished());
      end
    join_any
    repeat (10) @(posedge clk);

    if (rate_check) check_rate();
    if (!idle) fail("not idle after the last block");
    if (test_name inside {"urgent", "directed"} && !urgent_seen) fail("urgent never raised");
    if (test_name inside {"urgent", "directed"} && zero_ahead_seen == 0)
      fail("no queue-0 block taken ahead of an older readout");
    if (requests.size() != 0 || beats_in.size() != 0) fail("requests or beats left over");
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "tb_mz_sor: %0d errors, %0d failed assertions", errors, mz_check_pkg::failures);
    $display("PASS tb_mz_sor %s: %0d blocks, %0d bytes checked, %0d stalled readout cycles, %0d cycles",
             test_name, blocks_done, bytes_checked, stalls_seen, cycle);
    $finish;
  end

endmodule
