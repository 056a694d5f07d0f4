// Encode-job table and order: priority then age, queue-0 preemption at block boundaries, abort.
module mz_enc_jobs (
    input wire clk,
    input wire rst_n,

    // JOB EVENTS
    input wire         mz_jfe_job_valid_i,
    input wire [  5:0] mz_jfe_job_id_i,
    input wire [  7:0] mz_jfe_job_err_i,
    input wire [511:0] mz_jfe_job_desc_i,
    input wire [  7:0] mz_jfe_abort_i,

    // BLOCK COMMANDS
    // A block goes to the loader and its read to the reader in the same cycle. A skip has no read.
    output wire        mz_enc_cmd_valid_o,
    input  wire        mz_enc_cmd_ready_i,
    output wire        mz_enc_req_valid_o,
    input  wire        mz_enc_req_ready_i,
    output reg         mz_enc_cmd_skip_o,
    output reg  [ 5:0] mz_enc_cmd_job_o,
    output reg  [ 7:0] mz_enc_cmd_cb_o,
    output reg         mz_enc_cmd_first_o,
    output reg         mz_enc_cmd_last_o,
    output reg         mz_enc_cmd_slot_o,        // 1 for a queue-0 job
    output reg         mz_enc_cmd_nosched_o,     // not scheduled by CBGTI: for the CRCs alone
    output reg         mz_enc_cmd_bg_o,
    output reg  [ 8:0] mz_enc_cmd_zc_o,
    output reg  [15:0] mz_enc_cmd_kp_o,
    output reg  [15:0] mz_enc_cmd_k_o,
    output reg  [15:0] mz_enc_cmd_ncb_o,
    output reg  [15:0] mz_enc_cmd_e_o,
    output reg  [ 3:0] mz_enc_cmd_qm_o,
    output reg  [ 1:0] mz_enc_cmd_rv_o,
    output reg  [63:0] mz_enc_cmd_out_addr_o,
    output reg  [31:0] mz_enc_cmd_bit_offset_o,
    output reg  [ 7:0] mz_enc_cmd_num_cb_o,
    output reg         mz_enc_cmd_tb_crc24_o,    // CRC24A on the transport block, else CRC16
    output reg         mz_enc_cmd_cb_crc_o,      // CRC24B on each code block
    output reg  [ 5:0] mz_enc_cmd_start_byte_o,  // first payload byte within the first beat
    output reg  [10:0] mz_enc_cmd_bytes_o,       // payload bytes
    output reg  [ 1:0] mz_enc_cmd_crc_start_o,   // first transport-block CRC byte in the block
    output reg  [ 1:0] mz_enc_cmd_crc_bytes_o,   // transport-block CRC bytes in the block
    output reg  [63:0] mz_enc_req_base_o,
    output reg  [17:0] mz_enc_req_offset_o,
    output reg  [ 4:0] mz_enc_req_beats_o,

    // PREEMPTION AND ABORT
    // The scheduler keeps every block command that the loader has not taken, with its job. A
    // queue-0 job kills the blocks of the job in slot 0 and winds that job back to the first of
    // them. An abort kills the blocks of its queue, and the first of an aborted job that has no
    // block begun or live before it carries the job's skip, which the loader gives in its place.
    input  wire mz_enc_load_pop_i,   // the loader took the block at the head: begun, dropped or skip
    output wire mz_enc_head_dead_o,  // the block at the head is not begun
    output wire mz_enc_head_skip_o,  // and ends its job by a skip at its index
    output wire mz_enc_hold_o,       // the loader takes nothing in this cycle

    output wire mz_enc_jobs_idle_o
);

  `include "mz_defs.vh"

  localparam integer QUEUES = 8;
  localparam integer ENTRIES = 8;  // slots of one queue, the most JOBS_PER_QUEUE allows
  localparam integer F_RV = 0;  // fields of a job RAM word
  localparam integer F_QM = 2;
  localparam integer F_EB = 6;
  localparam integer F_EA = 22;
  localparam integer F_EA_COUNT = 38;
  localparam integer F_TBS_BIG = 46;
  localparam integer F_NCB = 47;
  localparam integer F_K = 63;
  localparam integer F_KP = 79;
  localparam integer F_C = 95;
  localparam integer F_ZC = 103;
  localparam integer F_BG = 112;
  localparam integer F_OUT_ADDR = 113;
  localparam integer F_IN_ADDR = 177;
  localparam integer F_TB_BYTES = 241;
  localparam integer F_CBG_EN = 262;
  localparam integer F_CBG_MAX = 263;
  localparam integer F_CBGTI = 267;
  localparam integer DESC_W = 275;

  // JOB RAM
  // Only the fields an encode job uses are kept, at the job id.
  wire is_encode = mz_jfe_job_valid_i && (mz_jfe_job_err_i == MZ_DE_NONE) &&
      (mz_jfe_job_desc_i[MZ_D_OP+:2] == MZ_OP_ENCODE);
  wire tbs_big = (mz_jfe_job_desc_i[MZ_D_TBS+:24] > 24'd3824);
  wire [DESC_W-1:0] desc_in = {
    mz_jfe_job_desc_i[MZ_D_CBGTI+:8],
    mz_jfe_job_desc_i[MZ_D_CBG_MAX+:4],
    mz_jfe_job_desc_i[MZ_D_CBG_EN],
    mz_jfe_job_desc_i[MZ_D_TBS+3+:21],
    mz_jfe_job_desc_i[MZ_D_IN_ADDR+:64],
    mz_jfe_job_desc_i[MZ_D_OUT_ADDR+:64],
    mz_jfe_job_desc_i[MZ_D_BG],
    mz_jfe_job_desc_i[MZ_D_ZC+:9],
    mz_jfe_job_desc_i[MZ_D_C+:8],
    mz_jfe_job_desc_i[MZ_D_KP+:16],
    mz_jfe_job_desc_i[MZ_D_K+:16],
    mz_jfe_job_desc_i[MZ_D_NCB+:16],
    tbs_big,
    mz_jfe_job_desc_i[MZ_D_EA_COUNT+:8],
    mz_jfe_job_desc_i[MZ_D_EA+:16],
    mz_jfe_job_desc_i[MZ_D_EB+:16],
    mz_jfe_job_desc_i[MZ_D_QM+:4],
    mz_jfe_job_desc_i[MZ_D_RV+:2]
  };
  wire [DESC_W-1:0] desc_out;
  wire desc_read;
  wire [5:0] desc_job;

  mz_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(DESC_W),
      .LANES(1)
  ) u_desc (
      .clk  (clk),
      .re   (desc_read),
      .raddr(desc_job),
      .rdata(desc_out),
      .we   (is_encode),
      .waddr(mz_jfe_job_id_i),
      .wdata(desc_in)
  );

  // WAITING JOBS
  // Each queue keeps the slots of its encode jobs that have not started, in arrival order.
  reg [2:0] entry_q[0:QUEUES*ENTRIES-1];
  reg [2:0] head_q[0:QUEUES-1];
  reg [3:0] count_q[0:QUEUES-1];
  reg [QUEUES-1:0] pop;
  wire [QUEUES-1:0] waiting;
  wire [QUEUES-1:0] aborted_waiting = waiting & mz_jfe_abort_i;
  wire [QUEUES*3-1:0] tails;
  genvar queue;

  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
      wire push = is_encode && (mz_jfe_job_id_i[5:3] == queue);
      wire [2:0] tail = head_q[queue] + count_q[queue][2:0];

      assign waiting[queue] = (count_q[queue] != 4'd0);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[queue]  <= 3'd0;
          count_q[queue] <= 4'd0;
        end else begin
          if (pop[queue]) begin
            head_q[queue] <= head_q[queue] + 3'd1;
          end
          count_q[queue] <= count_q[queue] + {3'd0, push} - {3'd0, pop[queue]};
        end
      end

      assign tails[queue*3+:3] = tail;
    end
  endgenerate

  always @(posedge clk) begin
    if (is_encode) begin
      entry_q[{mz_jfe_job_id_i[5:3], tails[mz_jfe_job_id_i[5:3]*3+:3]}] <= mz_jfe_job_id_i[2:0];
    end
  end

  // Lowest of queues 1 to 7 with a waiting job, and lowest queue with an aborted waiting job
  reg [2:0] first_low;
  reg [2:0] first_aborted;
  integer index;

  always @(*) begin
    first_low     = 3'd1;
    first_aborted = 3'd0;
    for (index = QUEUES - 1; index >= 0; index = index - 1) begin
      if (waiting[index] && (index != 0)) begin
        first_low = index[2:0];
      end
      if (aborted_waiting[index]) begin
        first_aborted = index[2:0];
      end
    end
  end

  wire [5:0] head_job_zero = {3'd0, entry_q[{3'd0, head_q[0]}]};
  wire [5:0] head_job_low = {first_low, entry_q[{first_low, head_q[first_low]}]};
  wire [5:0] head_job_aborted = {first_aborted, entry_q[{first_aborted, head_q[first_aborted]}]};

  // RUNNING JOBS
  // Slot 0 holds the running or preempted job of queues 1 to 7, slot 1 the queue-0 job.
  localparam [2:0] SC_PICK = 3'd0;
  localparam [2:0] SC_READ = 3'd1;
  localparam [2:0] SC_LOAD = 3'd2;
  localparam [2:0] SC_EMIT = 3'd3;
  localparam [2:0] SC_DIV = 3'd4;  // K2 = floor(C / M) at the start of a CBG job

  reg [2:0] state_q;
  reg [1:0] active_q;
  reg [5:0] slot_job_q[0:1];
  reg [7:0] slot_cb_q[0:1];
  reg [23:0] slot_byte_q[0:1];
  reg [31:0] slot_bit_q[0:1];
  reg [24:0] slot_left_q[0:1];
  // Code-block groups: the group of the next block, its index in the group, and the blocks
  // scheduled before it (j). A job has M = min(CBG_MAX, C) groups, the first M1 = C - M K2 of
  // K2 + 1 blocks and the rest of K2 (TS 38.214 section 5.1.7.1).
  reg [2:0] slot_grp_q[0:1];
  reg [7:0] slot_ingrp_q[0:1];
  reg [7:0] slot_sched_q[0:1];
  reg [7:0] slot_k2_q[0:1];
  reg [2:0] slot_m1_q[0:1];
  reg sel_q;
  reg bit_update_q;
  reg loaded_q;
  reg loaded_slot_q;

  // Position of the block in the command register
  reg [24:0] cmd_left_q;
  reg [2:0] cmd_grp_q;
  reg [7:0] cmd_ingrp_q;
  reg [7:0] cmd_sched_q;

  // Descriptor of the selected job
  reg [63:0] in_addr_q;
  reg [63:0] out_addr_q;
  reg bg_q;
  reg [8:0] zc_q;
  reg [7:0] c_q;
  reg [15:0] kp_q;
  reg [15:0] k_q;
  reg [15:0] ncb_q;
  reg tbs_big_q;
  reg [7:0] ea_count_q;
  reg [15:0] ea_q;
  reg [15:0] eb_q;
  reg [3:0] qm_q;
  reg [1:0] rv_q;
  reg [10:0] seg_bytes_q;
  reg cbg_en_q;
  reg [7:0] cbgti_q;

  // K2 and M1 of a CBG job from the shared group divider
  wire divide_done;
  wire [7:0] divide_k2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] divide_m;  // not needed, the last group ends with the last block
  wire [3:0] divide_m1;  // below M, so at most 7
  /* verilator lint_on UNUSEDSIGNAL */

  // A skip reads nothing, and neither does a last block whose payload is all transport-block CRC.
  reg cmd_valid_q;
  reg cmd_no_read_q;
  wire drop;
  wire dropping = drop;
  wire fire = cmd_valid_q && !dropping && mz_enc_cmd_ready_i && (cmd_no_read_q || mz_enc_req_ready_i);
  wire cmd_free = !cmd_valid_q || fire;

  assign mz_enc_cmd_valid_o = cmd_valid_q && !dropping && (cmd_no_read_q || mz_enc_req_ready_i);
  assign mz_enc_req_valid_o = cmd_valid_q && !dropping && !cmd_no_read_q && mz_enc_cmd_ready_i;

  // BLOCKS IN FLIGHT
  // Every block command that the loader has not taken, oldest at the head, with its slot, job and
  // position. The loader takes commands in order, so the head is its next block. Jobs of one slot
  // overlap there: a job starts while blocks of the one before still wait. A dead block is not
  // begun: the loader drops it with its beats, or gives its skip in its place.
  localparam integer FLIGHT = 4;  // command FIFO of the loader
  localparam integer P_BIT = 0;  // fields of a block position
  localparam integer P_LEFT = 32;
  localparam integer P_BYTE = 57;
  localparam integer P_CB = 81;
  localparam integer P_JOB = 89;
  localparam integer P_SLOT = 95;
  localparam integer P_GRP = 96;
  localparam integer P_INGRP = 99;
  localparam integer P_SCHED = 107;
  localparam integer POS_W = 115;

  reg [POS_W-1:0] flight_q[0:FLIGHT-1];
  reg [FLIGHT-1:0] dead_q;
  reg [FLIGHT-1:0] skip_here_q;
  reg [FLIGHT-1:0] flight_valid_q;  // by storage position
  reg [FLIGHT-1:0] flight_first_q;  // the head, one-hot
  reg [1:0] flight_head_q;
  reg [1:0] flight_tail_q;
  reg [2:0] flight_count_q;
  reg cmd_dead_q;  // the block in the command register is not to begin
  reg cmd_skip_here_q;
  wire cmd_block = cmd_valid_q && !mz_enc_cmd_skip_o;
  wire cmd_held = cmd_block && !mz_enc_cmd_slot_o && !cmd_dead_q;  // of the job in slot 0
  wire [POS_W-1:0] cmd_pos = {
    cmd_sched_q,
    cmd_ingrp_q,
    cmd_grp_q,
    mz_enc_cmd_slot_o,
    mz_enc_cmd_job_o,
    mz_enc_cmd_cb_o,
    mz_enc_req_offset_o,
    mz_enc_cmd_start_byte_o,
    cmd_left_q,
    mz_enc_cmd_bit_offset_o
  };
  wire flight_push = fire && !mz_enc_cmd_skip_o;

  // Entries by storage position. The preemption decision reads them in place and takes their
  // order from the one-hot head, because a head pointer that selects the entries first left the
  // decision too late for the clock. An entry keeps its job's skip from a later one when it is
  // live or carries that skip itself.
  reg [FLIGHT-1:0] entry_live;
  reg [FLIGHT-1:0] entry_keeps;
  reg [FLIGHT-1:0] entry_slot;
  reg [FLIGHT*6-1:0] entry_job;
  reg [FLIGHT*FLIGHT-1:0] ahead;  // [a*FLIGHT+b]: entry a is ahead of entry b
  reg [FLIGHT-1:0] kill_abort;
  reg [FLIGHT-1:0] kill_skip;
  reg [FLIGHT-1:0] kill_preempt;  // live entries of the job in slot 0
  reg [FLIGHT-1:0] cur0_first;  // the first of them, one-hot
  reg push_kept;  // an entry of the pushed block's job keeps its skip
  reg [1:0] slot_kept;  // an entry of the job in each slot keeps its skip
  reg [2:0] live0_count;  // live entries of slot 0
  reg [FLIGHT-1:0] kept_before;
  reg [FLIGHT-1:0] first_taken;
  integer a;
  integer b;
  integer step;

  always @(*) begin
    for (a = 0; a < FLIGHT; a = a + 1) begin
      entry_slot[a]     = flight_q[a][P_SLOT];
      entry_job[a*6+:6] = flight_q[a][P_JOB+:6];
      entry_live[a]     = flight_valid_q[a] && !dead_q[a];
      entry_keeps[a]    = flight_valid_q[a] && (!dead_q[a] || skip_here_q[a]);
      kill_preempt[a]   = entry_live[a] && !entry_slot[a] && (entry_job[a*6+:6] == slot_job_q[0]);
    end

    // a is ahead of b when the walk from a to b does not pass the head
    ahead = {FLIGHT * FLIGHT{1'b0}};
    for (a = 0; a < FLIGHT; a = a + 1) begin
      for (b = 0; b < FLIGHT; b = b + 1) begin
        if (a != b) begin
          ahead[a*FLIGHT+b] = 1'b1;
          for (step = 1; step < FLIGHT; step = step + 1) begin
            if (step <= ((b - a) & (FLIGHT - 1))) begin
              if (flight_first_q[(a+step)&(FLIGHT-1)]) begin
                ahead[a*FLIGHT+b] = 1'b0;
              end
            end
          end
        end
      end
    end

    kept_before = {FLIGHT{1'b0}};
    first_taken = {FLIGHT{1'b0}};
    push_kept   = 1'b0;
    slot_kept   = 2'b00;
    live0_count = {2'd0, cmd_held};
    for (b = 0; b < FLIGHT; b = b + 1) begin
      for (a = 0; a < FLIGHT; a = a + 1) begin
        if (ahead[a*FLIGHT+b] && entry_keeps[a] && (entry_job[a*6+:6] == entry_job[b*6+:6])) begin
          kept_before[b] = 1'b1;
        end
        if (ahead[a*FLIGHT+b] && kill_preempt[a]) begin
          first_taken[b] = 1'b1;
        end
      end
      if (entry_live[b] && !entry_slot[b]) begin
        live0_count = live0_count + 3'd1;
      end
      if (entry_keeps[b] && (entry_job[b*6+:6] == mz_enc_cmd_job_o)) begin
        push_kept = 1'b1;
      end
      if (entry_keeps[b] && (entry_job[b*6+:6] == slot_job_q[0])) begin
        slot_kept[0] = 1'b1;
      end
      if (entry_keeps[b] && (entry_job[b*6+:6] == slot_job_q[1])) begin
        slot_kept[1] = 1'b1;
      end
    end

    for (a = 0; a < FLIGHT; a = a + 1) begin
      kill_abort[a] = entry_live[a] && mz_jfe_abort_i[entry_job[a*6+3+:3]];
      kill_skip[a]  = kill_abort[a] && !kept_before[a];
      cur0_first[a] = kill_preempt[a] && !first_taken[a];
    end
  end

  wire cur0_live = (kill_preempt != {FLIGHT{1'b0}});  // a live entry of the job in slot 0

  // A queue-0 job waits until the job in slot 0 has no live block ahead of it. Those blocks die,
  // and the job is wound back to the first of them. Blocks of the job before it go on.
  wire slot0_aborted = mz_jfe_abort_i[slot_job_q[0][5:3]];
  assign drop = (state_q == SC_PICK) && waiting[0] && !active_q[1] && !slot0_aborted &&
      (cur0_live || cmd_held);
  assign mz_enc_hold_o = drop;
  assign mz_enc_head_dead_o = ((flight_first_q & flight_valid_q & dead_q) != {FLIGHT{1'b0}});
  assign mz_enc_head_skip_o = ((flight_first_q & skip_here_q) != {FLIGHT{1'b0}});

  // Position of the first live block of slot 0, or of the block in the command register
  reg [POS_W-1:0] first_pos;

  always @(*) begin
    first_pos = {POS_W{1'b0}};
    for (a = 0; a < FLIGHT; a = a + 1) begin
      first_pos = first_pos | (flight_q[a] & {POS_W{cur0_first[a]}});
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] resume = cur0_live ? first_pos : cmd_pos;  // slot and job unused
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] resume_cb = resume[P_CB+:8];
  wire [23:0] resume_byte = resume[P_BYTE+:24];
  wire [24:0] resume_left = resume[P_LEFT+:25];
  wire [31:0] resume_bit = resume[P_BIT+:32];
  wire [2:0] resume_grp = resume[P_GRP+:3];
  wire [7:0] resume_ingrp = resume[P_INGRP+:8];
  wire [7:0] resume_sched = resume[P_SCHED+:8];

  // A block in the command register dies with its queue's abort, and keeps that mark until it is
  // pushed, since the abort may fall once the job's skip has gone out. Whether it carries the skip
  // is settled in the same cycle as for the blocks ahead of it.
  wire cmd_aborted = cmd_block && mz_jfe_abort_i[mz_enc_cmd_job_o[5:3]];
  wire push_dead = cmd_dead_q || cmd_aborted;
  wire push_skip = cmd_dead_q ? cmd_skip_here_q : (cmd_aborted && !push_kept);
  wire [FLIGHT-1:0] push_at = {{(FLIGHT - 1) {1'b0}}, flight_push} << flight_tail_q;
  wire [FLIGHT-1:0] pop_at = mz_enc_load_pop_i ? flight_first_q : {FLIGHT{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_head_q   <= 2'd0;
      flight_tail_q   <= 2'd0;
      flight_first_q  <= {{(FLIGHT - 1) {1'b0}}, 1'b1};
      flight_valid_q  <= {FLIGHT{1'b0}};
      flight_count_q  <= 3'd0;
      dead_q          <= {FLIGHT{1'b0}};
      skip_here_q     <= {FLIGHT{1'b0}};
      cmd_dead_q      <= 1'b0;
      cmd_skip_here_q <= 1'b0;
    end else begin
      if (mz_enc_load_pop_i) begin
        flight_head_q  <= flight_head_q + 2'd1;
        flight_first_q <= {flight_first_q[FLIGHT-2:0], flight_first_q[FLIGHT-1]};
      end
      if (flight_push) begin
        flight_tail_q <= flight_tail_q + 2'd1;
      end
      flight_valid_q <= (flight_valid_q & ~pop_at) | push_at;
      flight_count_q <= flight_count_q + {2'd0, flight_push} - {2'd0, mz_enc_load_pop_i};
      dead_q <= dead_q | kill_abort | (drop ? kill_preempt : {FLIGHT{1'b0}});
      skip_here_q <= skip_here_q | kill_skip;
      if (flight_push) begin
        dead_q[flight_tail_q]      <= push_dead;
        skip_here_q[flight_tail_q] <= push_skip;
      end
      if (!cmd_block || fire) begin
        cmd_dead_q      <= 1'b0;
        cmd_skip_here_q <= 1'b0;
      end else if (cmd_aborted && !cmd_dead_q) begin
        cmd_dead_q      <= 1'b1;
        cmd_skip_here_q <= !push_kept;
      end
    end
  end

  always @(posedge clk) begin
    if (flight_push) begin
      flight_q[flight_tail_q] <= cmd_pos;
    end
  end

  // Entries in order from the head, for the checker and its cover points
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLIGHT*8-1:0] flight_jobs;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar entry;

  generate
    for (entry = 0; entry < FLIGHT; entry = entry + 1) begin : g_flight_jobs
      localparam [1:0] OFFSET = entry;
      wire [1:0] at = flight_head_q + OFFSET;
      wire valid = ({1'b0, OFFSET} < flight_count_q);

      assign flight_jobs[entry*8+:8] = {
        valid && !dead_q[at], flight_q[at][P_SLOT], flight_q[at][P_JOB+:6]
      };
    end
  endgenerate

  // An aborted job ends by a skip ahead of any new block: waiting jobs first, then a running or
  // preempted one. A running job whose blocks still wait in the loader, or in the command
  // register, gets its skip there, at the first of them, and its slot is just freed. Otherwise
  // its skip comes from the slot, at the index after its last block begun.
  wire [1:0] aborted_slot = active_q &
      {mz_jfe_abort_i[slot_job_q[1][5:3]], mz_jfe_abort_i[slot_job_q[0][5:3]]};
  wire [1:0] slot_in_flight = slot_kept |
      {cmd_block && (mz_enc_cmd_job_o == slot_job_q[1]), cmd_block && (mz_enc_cmd_job_o == slot_job_q[0])};
  wire [1:0] aborted_quiet = aborted_slot & slot_in_flight;
  wire [1:0] aborted_loud = aborted_slot & ~slot_in_flight;
  wire quiet = (state_q == SC_PICK) && (aborted_quiet != 2'b00);
  wire pick = (state_q == SC_PICK) && cmd_free && !drop && !quiet;
  wire skip_waiting = pick && (aborted_waiting != {QUEUES{1'b0}});
  wire skip_running = pick && !skip_waiting && (aborted_loud != 2'b00);
  wire skip_slot = aborted_loud[1];
  wire skip = skip_waiting || skip_running;
  wire [5:0] skip_job = skip_waiting ? head_job_aborted : slot_job_q[skip_slot];
  wire [7:0] skip_cb = skip_waiting ? 8'd0 : slot_cb_q[skip_slot];
  wire want_slot1 = active_q[1] || waiting[0];
  wire take_slot1 = pick && !skip && want_slot1;
  // A job of queues 1 to 7 starts with at most one live block of slot 0 ahead of it, so a queue-0
  // job finds at most one block of an earlier job there, which it lets begin.
  wire       take_slot0 = pick && !skip && !want_slot1 &&
      (active_q[0] || ((live0_count <= 3'd1) && (waiting[QUEUES-1:1] != {(QUEUES - 1) {1'b0}})));
  wire pick_slot = take_slot1;
  wire start_new = (take_slot1 && !active_q[1]) || (take_slot0 && !active_q[0]);
  wire need_load = start_new || !loaded_q || (loaded_slot_q != pick_slot);

  always @(*) begin
    pop = {QUEUES{1'b0}};
    if (skip_waiting) begin
      pop[first_aborted] = 1'b1;
    end else if (take_slot1 && !active_q[1]) begin
      pop[0] = 1'b1;
    end else if (take_slot0 && !active_q[0]) begin
      pop[first_low] = 1'b1;
    end
  end

  assign desc_read = (state_q == SC_READ);
  assign desc_job  = slot_job_q[sel_q];

  // BLOCK OF THE SELECTED JOB
  wire [5:0] job = slot_job_q[sel_q];
  wire [7:0] cb = slot_cb_q[sel_q];
  wire [23:0] byte_offset = slot_byte_q[sel_q];
  wire last = (cb == c_q - 8'd1);
  // A block not scheduled writes nothing. A scheduled block of a CBG job takes its E from j, the
  // blocks scheduled before it, so the blocks written are packed with no gap.
  wire [2:0] grp = slot_grp_q[sel_q];
  wire [7:0] ingrp = slot_ingrp_q[sel_q];
  wire [7:0] sched_before = slot_sched_q[sel_q];
  wire scheduled = !cbg_en_q || cbgti_q[grp];
  wire [7:0] e_index = cbg_en_q ? sched_before : cb;
  wire [15:0] block_e = !scheduled ? 16'd0 : (e_index < ea_count_q) ? ea_q : eb_q;
  wire [7:0] grp_size = slot_k2_q[sel_q] + {7'd0, (grp < slot_m1_q[sel_q])};
  wire grp_end = (ingrp + 8'd1 == grp_size);
  // Bytes of the transport block left from this block on, negative once its CRC has begun. A
  // block takes them up to K' - L, and fills the rest with CRC bytes, which can start in a block
  // before the last when K' - L is below L_TB.
  wire [24:0] remaining = slot_left_q[sel_q];
  wire crc_started = remaining[24] || (remaining == 25'd0);
  wire [10:0] block_bytes = crc_started ? 11'd0 :
      (remaining < {14'd0, seg_bytes_q}) ? remaining[10:0] : seg_bytes_q;
  wire [1:0] crc_bytes = seg_bytes_q[1:0] - block_bytes[1:0];  // 0 to 3 by the sizes above
  wire [1:0] crc_done = 2'd0 - remaining[1:0];  // CRC bytes in earlier blocks, 1 or 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] block_span = {5'd0, byte_offset[5:0]} + block_bytes + 11'd63;  // beats in [10:6]
  /* verilator lint_on UNUSEDSIGNAL */
  wire emit = (state_q == SC_EMIT);

  // Fields of a descriptor read from the RAM
  wire [15:0] load_kp = desc_out[F_KP+:16];
  wire [7:0] load_c = desc_out[F_C+:8];
  wire load_tbs_big = desc_out[F_TBS_BIG];
  wire load_cbg_en = desc_out[F_CBG_EN];
  wire [3:0] load_cbg_max = desc_out[F_CBG_MAX+:4];
  // A CBG job forms K2 and M1 when its first block is loaded, and only then
  wire load_divide = load_cbg_en && (slot_cb_q[sel_q] == 8'd0);
  wire divide_start = (state_q == SC_LOAD) && load_divide;
  // K' is at most 8,448 and K' - L a multiple of 8 by the descriptor checks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] load_payload = load_kp[13:0] - ((load_c > 8'd1) ? 14'd24 : 14'd0);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SC_PICK;
      active_q      <= 2'b00;
      sel_q         <= 1'b0;
      loaded_q      <= 1'b0;
      loaded_slot_q <= 1'b0;
      cmd_valid_q   <= 1'b0;
      bit_update_q  <= 1'b0;
      for (index = 0; index < 2; index = index + 1) begin
        slot_job_q[index]  <= 6'd0;
        slot_cb_q[index]   <= 8'd0;
        slot_byte_q[index] <= 24'd0;
        slot_bit_q[index]  <= 32'd0;
        slot_left_q[index] <= 25'd0;
      end
    end else begin
      if (fire) begin
        cmd_valid_q <= 1'b0;
      end
      // The next bit offset is summed from the command register in the cycle after the block,
      // which is always before the slot's next block.
      bit_update_q <= emit;
      if (bit_update_q) begin
        slot_bit_q[mz_enc_cmd_slot_o] <= mz_enc_cmd_bit_offset_o + {16'd0, mz_enc_cmd_e_o};
      end
      case (state_q)
        SC_PICK: begin
          if (skip) begin
            cmd_valid_q <= 1'b1;
            if (skip_running) begin
              active_q[skip_slot] <= 1'b0;
            end
          end else if (take_slot1 || take_slot0) begin
            sel_q   <= pick_slot;
            state_q <= need_load ? SC_READ : SC_EMIT;
            if (start_new) begin
              active_q[pick_slot]    <= 1'b1;
              slot_job_q[pick_slot]  <= take_slot1 ? head_job_zero : head_job_low;
              slot_cb_q[pick_slot]   <= 8'd0;
              slot_byte_q[pick_slot] <= 24'd0;
              slot_bit_q[pick_slot]  <= 32'd0;
              slot_grp_q[pick_slot]   <= 3'd0;
              slot_ingrp_q[pick_slot] <= 8'd0;
              slot_sched_q[pick_slot] <= 8'd0;
            end
          end
        end
        SC_READ: begin
          state_q <= SC_LOAD;
        end
        SC_LOAD: begin
          if (slot_cb_q[sel_q] == 8'd0) begin
            slot_left_q[sel_q] <= {4'd0, desc_out[F_TB_BYTES+:21]};
          end
          state_q       <= load_divide ? SC_DIV : SC_EMIT;
          loaded_q      <= 1'b1;
          loaded_slot_q <= sel_q;
        end
        SC_DIV: begin
          if (divide_done) begin
            slot_k2_q[sel_q] <= divide_k2;
            slot_m1_q[sel_q] <= divide_m1[2:0];
            state_q          <= SC_EMIT;
          end
        end
        default: begin
          state_q     <= SC_PICK;
          cmd_valid_q <= 1'b1;
          if (last) begin
            active_q[sel_q] <= 1'b0;
          end
          slot_cb_q[sel_q]   <= cb + 8'd1;
          slot_byte_q[sel_q] <= byte_offset + {13'd0, seg_bytes_q};
          slot_left_q[sel_q] <= remaining - {14'd0, seg_bytes_q};
          if (cbg_en_q) begin
            slot_sched_q[sel_q] <= sched_before + {7'd0, scheduled};
            slot_grp_q[sel_q]   <= grp + {2'd0, grp_end};
            slot_ingrp_q[sel_q] <= grp_end ? 8'd0 : ingrp + 8'd1;
          end
        end
      endcase

      // Wind slot 0 back to its first block not begun. This overrides the bit-offset update of
      // the block in the command register, which is one of those dropped.
      if (drop) begin
        if (cmd_held) begin
          cmd_valid_q <= 1'b0;
        end
        active_q[0]    <= 1'b1;
        slot_cb_q[0]   <= resume_cb;
        slot_byte_q[0] <= resume_byte;
        slot_left_q[0] <= resume_left;
        slot_bit_q[0]  <= resume_bit;
        slot_grp_q[0]  <= resume_grp;
        slot_ingrp_q[0] <= resume_ingrp;
        slot_sched_q[0] <= resume_sched;
      end

      // An aborted job whose skip comes from the loader leaves its slot
      if (quiet) begin
        active_q <= active_q & ~aborted_quiet;
      end
    end
  end

  always @(posedge clk) begin
    if (state_q == SC_LOAD) begin
      in_addr_q   <= desc_out[F_IN_ADDR+:64];
      out_addr_q  <= desc_out[F_OUT_ADDR+:64];
      bg_q        <= desc_out[F_BG];
      zc_q        <= desc_out[F_ZC+:9];
      c_q         <= load_c;
      kp_q        <= load_kp;
      k_q         <= desc_out[F_K+:16];
      ncb_q       <= desc_out[F_NCB+:16];
      tbs_big_q   <= load_tbs_big;
      ea_count_q  <= desc_out[F_EA_COUNT+:8];
      ea_q        <= desc_out[F_EA+:16];
      eb_q        <= desc_out[F_EB+:16];
      qm_q        <= desc_out[F_QM+:4];
      rv_q        <= desc_out[F_RV+:2];
      seg_bytes_q <= load_payload[13:3];
      cbg_en_q    <= load_cbg_en;
      cbgti_q     <= desc_out[F_CBGTI+:8];
    end
  end

  mz_cbg_divide u_divide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mz_cbg_divide_start_i(divide_start),
      .mz_cbg_divide_c_i    (load_c),
      .mz_cbg_divide_n_i    (load_cbg_max),
      .mz_cbg_divide_done_o (divide_done),
      .mz_cbg_divide_m_o    (divide_m),
      .mz_cbg_divide_k2_o   (divide_k2),
      .mz_cbg_divide_m1_o   (divide_m1)
  );

  // COMMAND REGISTER
  // Emit and skip never meet, so the late skip decision is the inner select.
  always @(posedge clk) begin
    if (emit) begin
      cmd_no_read_q           <= (block_bytes == 11'd0);
      mz_enc_cmd_skip_o       <= 1'b0;
      mz_enc_cmd_job_o        <= job;
      mz_enc_cmd_cb_o         <= cb;
      mz_enc_cmd_first_o      <= (cb == 8'd0);
      mz_enc_cmd_last_o       <= last;
      mz_enc_cmd_slot_o       <= sel_q;
      mz_enc_cmd_nosched_o    <= !scheduled;
      mz_enc_cmd_bg_o         <= bg_q;
      mz_enc_cmd_zc_o         <= zc_q;
      mz_enc_cmd_kp_o         <= kp_q;
      mz_enc_cmd_k_o          <= k_q;
      mz_enc_cmd_ncb_o        <= ncb_q;
      mz_enc_cmd_e_o          <= block_e;
      mz_enc_cmd_qm_o         <= qm_q;
      mz_enc_cmd_rv_o         <= rv_q;
      mz_enc_cmd_out_addr_o   <= out_addr_q;
      mz_enc_cmd_bit_offset_o <= slot_bit_q[sel_q];
      mz_enc_cmd_num_cb_o     <= c_q;
      mz_enc_cmd_tb_crc24_o   <= tbs_big_q;
      mz_enc_cmd_cb_crc_o     <= (c_q > 8'd1);
      mz_enc_cmd_start_byte_o <= byte_offset[5:0];
      mz_enc_cmd_bytes_o      <= block_bytes;
      mz_enc_cmd_crc_start_o  <= remaining[24] ? crc_done : 2'd0;
      mz_enc_cmd_crc_bytes_o  <= crc_bytes;
      mz_enc_req_base_o       <= in_addr_q;
      mz_enc_req_offset_o     <= byte_offset[23:6];
      mz_enc_req_beats_o      <= block_span[10:6];
    end else if (skip) begin
      cmd_no_read_q           <= 1'b1;
      mz_enc_cmd_skip_o       <= 1'b1;
      mz_enc_cmd_job_o        <= skip_job;
      mz_enc_cmd_cb_o         <= skip_cb;
      mz_enc_cmd_first_o      <= (skip_cb == 8'd0);
      mz_enc_cmd_last_o       <= 1'b1;
      mz_enc_cmd_slot_o       <= 1'b0;
      mz_enc_cmd_nosched_o    <= 1'b0;
      mz_enc_cmd_bg_o         <= 1'b0;
      mz_enc_cmd_zc_o         <= 9'd0;
      mz_enc_cmd_kp_o         <= 16'd0;
      mz_enc_cmd_k_o          <= 16'd0;
      mz_enc_cmd_ncb_o        <= 16'd0;
      mz_enc_cmd_e_o          <= 16'd0;
      mz_enc_cmd_qm_o         <= 4'd0;
      mz_enc_cmd_rv_o         <= 2'd0;
      mz_enc_cmd_out_addr_o   <= 64'd0;
      mz_enc_cmd_bit_offset_o <= 32'd0;
      mz_enc_cmd_num_cb_o     <= 8'd0;
      mz_enc_cmd_tb_crc24_o   <= 1'b0;
      mz_enc_cmd_cb_crc_o     <= 1'b0;
      mz_enc_cmd_start_byte_o <= 6'd0;
      mz_enc_cmd_bytes_o      <= 11'd0;
      mz_enc_cmd_crc_start_o  <= 2'd0;
      mz_enc_cmd_crc_bytes_o  <= 2'd0;
      mz_enc_req_base_o       <= 64'd0;
      mz_enc_req_offset_o     <= 18'd0;
      mz_enc_req_beats_o      <= 5'd0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      cmd_left_q  <= remaining;
      cmd_grp_q   <= grp;
      cmd_ingrp_q <= ingrp;
      cmd_sched_q <= sched_before;
    end
  end

  assign mz_enc_jobs_idle_o = (waiting == {QUEUES{1'b0}}) && (active_q == 2'b00) &&
      (state_q == SC_PICK) && !cmd_valid_q;

endmodule
