// Input buffer states, engine starts by priority then age, aborts and drops.
module mz_dsp_sch #(
    parameter NUM_ENGINES = 2,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // CLAIMS FROM THE INGRESS
    input  wire                         mz_dsp_sch_claim_i,
    input  wire [                  2:0] mz_dsp_sch_claim_buf_i,
    input  wire [                  2:0] mz_dsp_sch_claim_queue_i,
    input  wire [            CBP_W-1:0] mz_dsp_sch_claim_prm_i,
    input  wire                         mz_dsp_sch_q0_wait_i,
    output wire                         mz_dsp_sch_free_any_o,
    output wire                         mz_dsp_sch_free_low_o,
    output wire [                  2:0] mz_dsp_sch_free_buf_o,
    // RATE RECOVERY
    input  wire                         mz_dsp_sch_done_valid_i,
    input  wire [                  2:0] mz_dsp_sch_done_buf_i,
    // QUEUE ABORT
    input  wire [                  7:0] mz_dsp_sch_abort_i,
    // ENGINES
    output wire [      NUM_ENGINES-1:0] mz_dsp_sch_cmd_valid_o,
    input  wire [      NUM_ENGINES-1:0] mz_dsp_sch_cmd_ready_i,
    output wire [NUM_ENGINES*CBP_W-1:0] mz_dsp_sch_eng_prm_o,
    output wire [      NUM_ENGINES-1:0] mz_dsp_sch_eng_abort_o,
    output wire [    NUM_ENGINES*3-1:0] mz_dsp_sch_eng_buf_o,
    input  wire [      NUM_ENGINES-1:0] mz_dsp_sch_res_fire_i,
    // POOL OWNERSHIP
    output wire [    2*NUM_ENGINES-1:0] mz_dsp_sch_buf_run_o,
    output wire [  2*NUM_ENGINES*2-1:0] mz_dsp_sch_buf_eng_o,
    // DROPS
    output reg                          mz_dsp_sch_drop_valid_o,
    output reg  [                  5:0] mz_dsp_sch_drop_job_o,
    output reg  [                  7:0] mz_dsp_sch_drop_cb_o,
    output wire                         mz_dsp_sch_idle_o
);

  `include "mz_defs.vh"

  localparam ENGINES = NUM_ENGINES;
  localparam BUFFERS = 2 * NUM_ENGINES;
  localparam BUF_W = $clog2(BUFFERS);
  localparam integer LOW_LIMIT = BUFFERS - 1;
  localparam ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_RX = 2'd1;  // claimed, being received, walked and packed
  localparam [1:0] BUF_READY = 2'd2;
  localparam [1:0] BUF_RUN = 2'd3;

  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_CMD = 2'd1;
  localparam [1:0] ENG_BUSY = 2'd2;

  // BUFFERS
  reg [      1:0] buf_state_q[0:BUFFERS-1];
  reg [      2:0] buf_queue_q[0:BUFFERS-1];
  reg             buf_drop_q [0:BUFFERS-1];
  reg [ENG_W-1:0] buf_eng_q  [0:BUFFERS-1];
  reg [CBP_W-1:0] buf_prm_q  [0:BUFFERS-1];
  reg [BUFFERS-1:0] older_q  [0:BUFFERS-1];  // older_q[i][j]: buffer i became ready before j

  // ENGINES
  reg [      1:0] eng_state_q[0:ENGINES-1];
  reg [      2:0] eng_buf_q  [0:ENGINES-1];
  reg [      2:0] eng_queue_q[0:ENGINES-1];
  reg [CBP_W-1:0] eng_prm_q  [0:ENGINES-1];

  // FREE BUFFERS
  // Queues other than 0 may hold at most 2 NUM_ENGINES - 1 buffers, which keeps one for queue 0.
  wire [BUFFERS-1:0] is_free;
  wire [BUFFERS-1:0] is_ready;
  wire [BUFFERS-1:0] is_low;
  wire [BUFFERS-1:0] is_q0_rx;
  wire [BUFFERS-1:0] drop_want;
  wire [BUFFERS-1:0] start_want;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buf_flags
      assign is_free[buffer] = (buf_state_q[buffer] == BUF_FREE);
      assign is_ready[buffer] = (buf_state_q[buffer] == BUF_READY);
      assign is_low[buffer] = !is_free[buffer] && (buf_queue_q[buffer] != 3'd0);
      assign is_q0_rx[buffer] = (buf_state_q[buffer] == BUF_RX) && (buf_queue_q[buffer] == 3'd0);
      assign drop_want[buffer] = is_ready[buffer] && buf_drop_q[buffer];
      assign start_want[buffer] = is_ready[buffer] && !buf_drop_q[buffer];
      assign mz_dsp_sch_buf_run_o[buffer] = (buf_state_q[buffer] == BUF_RUN);
      assign mz_dsp_sch_buf_eng_o[buffer*2+:2] = {{(2 - ENG_W) {1'b0}}, buf_eng_q[buffer]};
    end
  endgenerate

  function [3:0] lowest;  // {found, index}
    input [7:0] bits;
    integer bit_index;
    begin
      lowest = 4'd0;
      for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
        if (bits[bit_index]) begin
          lowest = {1'b1, bit_index[2:0]};
        end
      end
    end
  endfunction

  function [3:0] ones;
    input [7:0] bits;
    integer bit_index;
    begin
      ones = 4'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        ones = ones + {3'd0, bits[bit_index]};
      end
    end
  endfunction

  wire [7:0] free_wide = {{(8 - BUFFERS) {1'b0}}, is_free};
  wire [3:0] free_pick = lowest(free_wide);
  wire [3:0] low_held = ones({{(8 - BUFFERS) {1'b0}}, is_low});

  assign mz_dsp_sch_free_any_o = free_pick[3];
  assign mz_dsp_sch_free_low_o = free_pick[3] && (low_held < LOW_LIMIT[3:0]);
  assign mz_dsp_sch_free_buf_o = free_pick[2:0];

  // START SELECTION
  // The highest-priority queue among ready blocks, then the oldest block of that queue.
  wire [7:0] queue_present;
  integer    scan;
  reg  [7:0] present_acc;

  always @* begin
    present_acc = 8'd0;
    for (scan = 0; scan < BUFFERS; scan = scan + 1) begin
      if (start_want[scan]) begin
        present_acc[buf_queue_q[scan]] = 1'b1;
      end
    end
  end

  assign queue_present = present_acc;

  wire [3:0] queue_pick = lowest(queue_present);
  wire [BUFFERS-1:0] of_best;
  wire [BUFFERS-1:0] oldest;

  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_pick
      wire [BUFFERS-1:0] older_than_me;
      genvar other;
      for (other = 0; other < BUFFERS; other = other + 1) begin : g_col
        assign older_than_me[other] = older_q[other][buffer];
      end
      assign of_best[buffer] = start_want[buffer] && (buf_queue_q[buffer] == queue_pick[2:0]);
      assign oldest[buffer] = of_best[buffer] && !(|(of_best & older_than_me));
    end
  endgenerate

  wire [3:0] start_pick = lowest({{(8 - BUFFERS) {1'b0}}, oldest});
  wire [2:0] start_buf = start_pick[2:0];

  // SELECTED BUFFERS
  // Buffers are picked by compare, because a build of three engines leaves buffer numbers 6 and 7.
  reg  [      2:0] start_queue;
  reg  [CBP_W-1:0] start_prm;
  reg  [      5:0] drop_job;
  reg  [      7:0] drop_cb;
  wire [      3:0] drop_pick;
  integer          select;

  always @* begin
    start_queue = 3'd0;
    start_prm   = {CBP_W{1'b0}};
    drop_job    = 6'd0;
    drop_cb     = 8'd0;
    for (select = 0; select < BUFFERS; select = select + 1) begin
      if (start_buf == select[2:0]) begin
        start_queue = buf_queue_q[select];
        start_prm   = buf_prm_q[select];
      end
      if (drop_pick[2:0] == select[2:0]) begin
        drop_job = buf_prm_q[select][MZ_P_JOB+:6];
        drop_cb  = buf_prm_q[select][MZ_P_CB+:8];
      end
    end
  end

  // Checker views: ready blocks older than the one started, and waiting queue-0 blocks.
  wire [BUFFERS-1:0] start_older;
  wire [BUFFERS-1:0] q0_ready;

  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_order
      wire [7:0] older_wide = {{(8 - BUFFERS) {1'b0}}, older_q[buffer]};

      assign start_older[buffer] = start_want[buffer] && (buf_queue_q[buffer] == start_queue) &&
          older_wide[start_buf];
      assign q0_ready[buffer] = start_want[buffer] && (buf_queue_q[buffer] == 3'd0);
    end
  endgenerate

  // Engine choice and the queue-0 reservation
  wire [ENGINES-1:0] eng_idle;
  wire [ENGINES-1:0] eng_busy;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_eng_idle
      assign eng_idle[engine] = (eng_state_q[engine] == ENG_IDLE);
      assign eng_busy[engine] = (eng_state_q[engine] == ENG_BUSY);
    end
  endgenerate

  wire [3:0] eng_pick = lowest({{(8 - ENGINES) {1'b0}}, eng_idle});
  wire [3:0] idle_count = ones({{(8 - ENGINES) {1'b0}}, eng_idle});
  wire [3:0] q0_pending = ones({{(8 - BUFFERS) {1'b0}}, is_q0_rx}) +
      {3'd0, mz_dsp_sch_q0_wait_i};
  wire       start_allowed = (queue_pick[2:0] == 3'd0) || (idle_count > q0_pending);
  wire       start = start_pick[3] && eng_pick[3] && start_allowed;
  wire [ENG_W-1:0] start_eng = eng_pick[ENG_W-1:0];

  // DROP
  assign drop_pick = lowest({{(8 - BUFFERS) {1'b0}}, drop_want});
  wire       drop = drop_pick[3];

  // BUFFER UPDATE
  wire [BUFFERS-1:0] claim_hot = mz_dsp_sch_claim_i ?
      ({{(BUFFERS - 1) {1'b0}}, 1'b1} << mz_dsp_sch_claim_buf_i) : {BUFFERS{1'b0}};
  wire [BUFFERS-1:0] done_hot = mz_dsp_sch_done_valid_i ?
      ({{(BUFFERS - 1) {1'b0}}, 1'b1} << mz_dsp_sch_done_buf_i) : {BUFFERS{1'b0}};
  wire [BUFFERS-1:0] start_hot = start ? ({{(BUFFERS - 1) {1'b0}}, 1'b1} << start_buf) :
      {BUFFERS{1'b0}};
  wire [BUFFERS-1:0] drop_hot = drop ? ({{(BUFFERS - 1) {1'b0}}, 1'b1} << drop_pick[2:0]) :
      {BUFFERS{1'b0}};
  wire [ENGINES-1:0] start_eng_hot = start ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << start_eng) :
      {ENGINES{1'b0}};
  wire [BUF_W-1:0] claim_index = mz_dsp_sch_claim_buf_i[BUF_W-1:0];
  reg  [BUFFERS-1:0] release_hot;
  integer index;
  integer column;

  always @* begin
    release_hot = {BUFFERS{1'b0}};
    for (index = 0; index < ENGINES; index = index + 1) begin
      if (mz_dsp_sch_res_fire_i[index]) begin
        release_hot = release_hot | ({{(BUFFERS - 1) {1'b0}}, 1'b1} << eng_buf_q[index]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < BUFFERS; index = index + 1) begin
        buf_state_q[index] <= BUF_FREE;
        buf_queue_q[index] <= 3'd0;
        buf_drop_q[index]  <= 1'b0;
        buf_eng_q[index]   <= {ENG_W{1'b0}};
        older_q[index]     <= {BUFFERS{1'b0}};
      end
    end else begin
      for (index = 0; index < BUFFERS; index = index + 1) begin
        if (claim_hot[index]) begin
          buf_state_q[index] <= BUF_RX;
          buf_queue_q[index] <= mz_dsp_sch_claim_queue_i;
          buf_drop_q[index]  <= mz_dsp_sch_abort_i[mz_dsp_sch_claim_queue_i];
        end else begin
          if (((buf_state_q[index] == BUF_RX) || (buf_state_q[index] == BUF_READY)) &&
              mz_dsp_sch_abort_i[buf_queue_q[index]]) begin
            buf_drop_q[index] <= 1'b1;
          end
          if (done_hot[index]) begin
            buf_state_q[index] <= BUF_READY;
            for (column = 0; column < BUFFERS; column = column + 1) begin
              older_q[index][column] <= 1'b0;
            end
          end
          if (start_hot[index]) begin
            buf_state_q[index] <= BUF_RUN;
            buf_eng_q[index]   <= start_eng;
          end
          if (drop_hot[index] || release_hot[index]) begin
            buf_state_q[index] <= BUF_FREE;
          end
        end
        // A block becoming ready is younger than every block already waiting.
        for (column = 0; column < BUFFERS; column = column + 1) begin
          if (done_hot[column] && !done_hot[index]) begin
            older_q[index][column] <= is_ready[index];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mz_dsp_sch_claim_i) begin
      buf_prm_q[claim_index] <= mz_dsp_sch_claim_prm_i;
    end
  end

  // ENGINE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < ENGINES; index = index + 1) begin
        eng_state_q[index] <= ENG_IDLE;
        eng_buf_q[index]   <= 3'd0;
        eng_queue_q[index] <= 3'd0;
      end
    end else begin
      for (index = 0; index < ENGINES; index = index + 1) begin
        if (start_eng_hot[index]) begin
          eng_state_q[index] <= ENG_CMD;
          eng_buf_q[index]   <= start_buf;
          eng_queue_q[index] <= start_queue;
        end else if ((eng_state_q[index] == ENG_CMD) && mz_dsp_sch_cmd_ready_i[index]) begin
          eng_state_q[index] <= ENG_BUSY;
        end else if (mz_dsp_sch_res_fire_i[index]) begin
          eng_state_q[index] <= ENG_IDLE;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < ENGINES; index = index + 1) begin
      if (start_eng_hot[index]) begin
        eng_prm_q[index] <= start_prm;
      end
    end
  end

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_eng_out
      assign mz_dsp_sch_cmd_valid_o[engine] = (eng_state_q[engine] == ENG_CMD);
      assign mz_dsp_sch_eng_prm_o[engine*CBP_W+:CBP_W] = eng_prm_q[engine];
      assign mz_dsp_sch_eng_abort_o[engine] = (eng_state_q[engine] == ENG_BUSY) &&
          mz_dsp_sch_abort_i[eng_queue_q[engine]];
      assign mz_dsp_sch_eng_buf_o[engine*3+:3] = eng_buf_q[engine];
    end
  endgenerate

  // DROP EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_dsp_sch_drop_valid_o <= 1'b0;
      mz_dsp_sch_drop_job_o   <= 6'd0;
      mz_dsp_sch_drop_cb_o    <= 8'd0;
    end else begin
      mz_dsp_sch_drop_valid_o <= drop;
      if (drop) begin
        mz_dsp_sch_drop_job_o <= drop_job;
        mz_dsp_sch_drop_cb_o  <= drop_cb;
      end
    end
  end

  wire unused = queue_pick[3] | (|eng_pick) | (|start_older) | (|q0_ready) | (|eng_busy);

  assign mz_dsp_sch_idle_o = (&is_free) && (&eng_idle) && !mz_dsp_sch_drop_valid_o;

endmodule
