// Ingress of the dispatcher: per-queue uplink job lists, tag match, held packets and drain table.
module mz_dsp_ing #(
    parameter JOBS_PER_QUEUE = 4,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // LLR STREAM
    input  wire                   s_axis_llr_tvalid,
    output wire                   s_axis_llr_tready,
    input  wire [          511:0] s_axis_llr_tdata,
    input  wire [            7:0] s_axis_llr_tuser,
    input  wire                   s_axis_llr_tlast,
    // JOB EVENTS AND CONTROLS
    input  wire                   mz_dsp_ing_job_valid_i,
    input  wire [            5:0] mz_dsp_ing_job_id_i,
    input  wire [            7:0] mz_dsp_ing_job_err_i,
    input  wire [            1:0] mz_dsp_ing_job_op_i,
    input  wire [            7:0] mz_dsp_ing_job_tag_i,
    input  wire [            7:0] mz_dsp_ing_job_sched_i,  // C', packets due
    input  wire [            7:0] mz_dsp_ing_abort_i,
    input  wire                   mz_dsp_ing_stop_i,
    input  wire                   mz_dsp_ing_discard_i,
    input  wire                   mz_dsp_ing_drain_clear_i,
    input  wire [            2:0] mz_dsp_ing_drain_index_i,
    // STATUS
    output reg                    mz_dsp_ing_held_o,
    output wire [            7:0] mz_dsp_ing_held_tag_o,
    output wire                   mz_dsp_ing_closed_o,
    output wire [            7:0] mz_dsp_ing_drain_valid_o,
    output wire [           63:0] mz_dsp_ing_drain_tag_o,
    output wire [          127:0] mz_dsp_ing_drain_count_o,
    output wire                   mz_dsp_ing_idle_o,
    // CODE-BLOCK PARAMETERS
    output wire                   mz_dsp_ing_cbq_valid_o,
    input  wire                   mz_dsp_ing_cbq_ready_i,
    output wire [            5:0] mz_dsp_ing_cbq_job_o,
    output wire [            7:0] mz_dsp_ing_cbq_cb_o,
    input  wire                   mz_dsp_ing_cbp_valid_i,
    output wire                   mz_dsp_ing_cbp_ready_o,
    input  wire [      CBP_W-1:0] mz_dsp_ing_cbp_prm_i,
    // POOL
    input  wire                   mz_dsp_ing_free_any_i,   // a buffer is free
    input  wire                   mz_dsp_ing_free_low_i,   // a buffer other than the reserved one
    input  wire [            2:0] mz_dsp_ing_free_buf_i,
    output wire                   mz_dsp_ing_claim_o,      // pulse: the packet takes the buffer
    output wire [            2:0] mz_dsp_ing_claim_buf_o,
    output wire [            2:0] mz_dsp_ing_claim_queue_o,
    output wire [      CBP_W-1:0] mz_dsp_ing_claim_prm_o,
    output wire                   mz_dsp_ing_q0_wait_o,    // a queue-0 packet is matched, no buffer yet
    // RECEIVE PATH
    output wire                   mz_dsp_ing_rx_valid_o,
    input  wire                   mz_dsp_ing_rx_ready_i,
    output wire [          511:0] mz_dsp_ing_rx_data_o,
    output wire                   mz_dsp_ing_rx_last_o,
    output wire [      CBP_W-1:0] mz_dsp_ing_rx_prm_o,
    output wire [            2:0] mz_dsp_ing_rx_buf_o,
    output wire                   mz_dsp_ing_rx_drop_o
);

  `include "mz_defs.vh"

  localparam QUEUES = 8;
  localparam JPQ = JOBS_PER_QUEUE;
  localparam PTR_W = $clog2(JPQ);
  localparam ENTRIES = QUEUES << PTR_W;  // each queue owns a power-of-two run of entries
  localparam integer LAST_SLOT = JPQ - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_SLOT[PTR_W-1:0];
  localparam DRAINS = 8;
  localparam [15:0] COUNT_FOREVER = 16'hFFFF;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MATCH = 3'd1;  // first beat seen, not accepted
  localparam [2:0] ST_CBQ = 3'd2;
  localparam [2:0] ST_CBP = 3'd3;
  localparam [2:0] ST_STREAM = 3'd4;
  localparam [2:0] ST_DROP = 3'd5;  // drain entry match, accept and drop
  localparam [2:0] ST_DISCARD = 3'd6;
  localparam [2:0] ST_CLOSED = 3'd7;

  reg  [2:0] state_q;
  reg  [7:0] tag_q;
  reg  [2:0] cur_queue_q;
  reg  [5:0] cur_job_q;
  reg  [7:0] cur_cb_q;
  reg  [2:0] cur_drain_q;
  reg  [2:0] buf_q;
  reg  [CBP_W-1:0] prm_q;

  // REGISTERED CONTROLS
  // Job events and aborts come from the front end's registers and are taken a cycle late.
  reg  [7:0] abort_q;
  reg        job_valid_q;
  reg  [5:0] job_id_q;
  reg  [7:0] job_err_q;
  reg  [1:0] job_op_q;
  reg  [7:0] job_tag_q;
  reg  [7:0] job_sched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q     <= 8'd0;
      job_valid_q <= 1'b0;
      job_id_q    <= 6'd0;
      job_err_q   <= 8'd0;
      job_op_q    <= 2'd0;
      job_tag_q   <= 8'd0;
      job_sched_q <= 8'd0;
    end else begin
      abort_q     <= mz_dsp_ing_abort_i;
      job_valid_q <= mz_dsp_ing_job_valid_i;
      job_id_q    <= mz_dsp_ing_job_id_i;
      job_err_q   <= mz_dsp_ing_job_err_i;
      job_op_q    <= mz_dsp_ing_job_op_i;
      job_tag_q   <= mz_dsp_ing_job_tag_i;
      job_sched_q <= mz_dsp_ing_job_sched_i;
    end
  end

  wire beat_fire = s_axis_llr_tvalid && s_axis_llr_tready;
  wire skid_empty;
  wire last_fire = beat_fire && s_axis_llr_tlast;
  wire in_packet = (state_q == ST_CBQ) || (state_q == ST_CBP) || (state_q == ST_STREAM);
  wire closed = (state_q == ST_CLOSED);

  // JOB LISTS
  // Each queue keeps its uplink jobs that still expect packets, oldest at the head. A job expects
  // C' packets, numbered j = 0 to C' - 1.
  reg  [2:0] slot_q     [0:ENTRIES-1];
  reg  [7:0] jtag_q     [0:ENTRIES-1];
  reg  [7:0] jc_q       [0:ENTRIES-1];
  reg  [PTR_W-1:0] head_q [0:QUEUES-1];
  reg  [PTR_W-1:0] tail_q [0:QUEUES-1];
  reg  [3:0] count_q    [0:QUEUES-1];
  reg  [7:0] received_q [0:QUEUES-1];

  wire [QUEUES-1:0] head_valid;
  wire [QUEUES*8-1:0] head_tag;
  wire [QUEUES*8-1:0] head_c;
  wire [QUEUES*3-1:0] head_slot;
  wire [QUEUES-1:0] live_hit;

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_head
      assign head_valid[queue] = (count_q[queue] != 4'd0);
      localparam [2:0] QUEUE_ID = queue;
      wire [PTR_W+2:0] head_index = {QUEUE_ID, head_q[queue]};
      assign head_tag[queue*8+:8] = jtag_q[head_index];
      assign head_c[queue*8+:8] = jc_q[head_index];
      assign head_slot[queue*3+:3] = slot_q[head_index];
      assign live_hit[queue] = head_valid[queue] && !abort_q[queue] &&
          (head_tag[queue*8+:8] == tag_q);
    end
  endgenerate

  // DRAIN TABLE
  reg  [ DRAINS-1:0] drain_valid_q;
  reg  [        7:0] drain_tag_q     [0:DRAINS-1];
  reg  [       15:0] drain_count_q   [0:DRAINS-1];
  reg  [ DRAINS-1:0] drain_pending_q;  // cleared while its packet drops, frees at TLAST
  wire [ DRAINS-1:0] drain_hit;

  genvar entry;
  generate
    for (entry = 0; entry < DRAINS; entry = entry + 1) begin : g_drain
      assign drain_hit[entry] = drain_valid_q[entry] && (drain_tag_q[entry] == tag_q);
      assign mz_dsp_ing_drain_tag_o[entry*8+:8] = drain_tag_q[entry];
      assign mz_dsp_ing_drain_count_o[entry*16+:16] = drain_count_q[entry];
    end
  endgenerate

  assign mz_dsp_ing_drain_valid_o = drain_valid_q;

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

  // MATCH
  wire [3:0] live_pick = lowest(live_hit);
  wire [3:0] drain_pick = lowest(drain_hit);
  wire [2:0] live_queue = live_pick[2:0];
  wire       live_room = (live_queue == 3'd0) ? mz_dsp_ing_free_any_i : mz_dsp_ing_free_low_i;
  wire       matching = (state_q == ST_MATCH) && !mz_dsp_ing_stop_i;
  wire       commit = matching && live_pick[3] && live_room;
  wire       to_drop = matching && !live_pick[3] && drain_pick[3];
  wire       unmatched = matching && !live_pick[3] && !drain_pick[3];
  wire [7:0] commit_cb = received_q[live_queue];
  wire       commit_last = (commit_cb + 8'd1 >= head_c[live_queue*8+:8]);

  // The list update of a commit lands a cycle later, while the packet is already in progress,
  // so no match or cancellation can see the old head in between.
  reg        commit_q;
  reg        commit_pop_q;
  reg  [2:0] commit_queue_q;
  reg  [7:0] commit_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q       <= 1'b0;
      commit_pop_q   <= 1'b0;
      commit_queue_q <= 3'd0;
      commit_next_q  <= 8'd0;
    end else begin
      commit_q       <= commit;
      commit_pop_q   <= commit && commit_last;
      commit_queue_q <= live_queue;
      commit_next_q  <= commit_cb + 8'd1;
    end
  end

  // CANCELLATION
  // Jobs of an aborted queue, and every job once the ingress is closed, leave the lists with a
  // drain entry for the packets still due, one job per cycle.
  wire       job_decode = job_valid_q && (job_op_q == MZ_OP_DECODE);
  wire       job_live = job_decode && (job_err_q == MZ_DE_NONE);
  wire       job_bad = job_decode && (job_err_q != MZ_DE_NONE) && (job_err_q != MZ_JOB_ERR_FETCH);
  wire [2:0] job_queue = job_id_q[5:3];
  wire       job_ended = job_live && (abort_q[job_queue] || closed);
  wire       job_push = job_live && !job_ended;
  wire       job_drain = job_bad || job_ended;

  wire [QUEUES-1:0] cancel_want;

  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_cancel
      assign cancel_want[queue] = head_valid[queue] && (closed || (abort_q[queue] &&
          !(in_packet && (cur_queue_q == queue))));
    end
  endgenerate

  // A cancelled job leaves its list at once and reaches the drain table a cycle later, where a
  // job event with a descriptor error goes first.
  reg        cancelled_q;
  reg [ 7:0] cancelled_tag_q;
  reg [15:0] cancelled_count_q;

  wire [3:0] cancel_pick = lowest(cancel_want);
  wire [2:0] cancel_queue = cancel_pick[2:0];
  wire       cancel_alloc = cancelled_q && !job_drain;
  wire       cancel = cancel_pick[3] && (!cancelled_q || cancel_alloc);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q       <= 1'b0;
      cancelled_tag_q   <= 8'd0;
      cancelled_count_q <= 16'd0;
    end else if (cancel) begin
      cancelled_q       <= 1'b1;
      cancelled_tag_q   <= head_tag[cancel_queue*8+:8];
      cancelled_count_q <= {8'd0, head_c[cancel_queue*8+:8] - received_q[cancel_queue]};
    end else if (cancel_alloc) begin
      cancelled_q <= 1'b0;
    end
  end

  // Drain entry allocation
  wire [3:0] free_pick = lowest(~drain_valid_q);
  wire       alloc = job_drain || cancel_alloc;
  wire [7:0] alloc_tag = job_drain ? job_tag_q : cancelled_tag_q;
  // C' is known only once checks 5 and 13 to 16 pass, so a job refused by one of them drains
  // until cleared.
  wire        sched_unknown = (job_err_q <= MZ_DE_TBS) ||
      ((job_err_q >= MZ_DE_CBG_MAX) && (job_err_q <= MZ_DE_CBG_EA_COUNT));
  wire [15:0] alloc_count = job_drain ?
      ((job_bad && sched_unknown) ? COUNT_FOREVER : {8'd0, job_sched_q}) :
      cancelled_count_q;

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      tag_q       <= 8'd0;
      cur_queue_q <= 3'd0;
      cur_job_q   <= 6'd0;
      cur_cb_q    <= 8'd0;
      cur_drain_q <= 3'd0;
      buf_q       <= 3'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (mz_dsp_ing_stop_i) begin
            state_q <= ST_CLOSED;
          end else if (s_axis_llr_tvalid && skid_empty) begin
            state_q <= ST_MATCH;
            tag_q   <= s_axis_llr_tuser;
          end
        end
        ST_MATCH: begin
          if (mz_dsp_ing_stop_i) begin
            state_q <= ST_CLOSED;
          end else if (commit) begin
            state_q     <= ST_CBQ;
            cur_queue_q <= live_queue;
            cur_job_q   <= {live_queue, head_slot[live_queue*3+:3]};
            cur_cb_q    <= commit_cb;
          end else if (to_drop) begin
            state_q     <= ST_DROP;
            cur_drain_q <= drain_pick[2:0];
          end else if (unmatched && mz_dsp_ing_discard_i) begin
            state_q <= ST_DISCARD;
          end
        end
        ST_CBQ: begin
          if (mz_dsp_ing_cbq_ready_i) begin
            state_q <= ST_CBP;
          end
        end
        ST_CBP: begin
          if (mz_dsp_ing_cbp_valid_i) begin
            state_q <= ST_STREAM;
            buf_q   <= mz_dsp_ing_free_buf_i;
          end
        end
        ST_STREAM, ST_DROP, ST_DISCARD: begin
          if (last_fire) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (!mz_dsp_ing_stop_i) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((state_q == ST_CBP) && mz_dsp_ing_cbp_valid_i) begin
      prm_q <= mz_dsp_ing_cbp_prm_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_dsp_ing_held_o <= 1'b0;
    end else begin
      mz_dsp_ing_held_o <= unmatched && !mz_dsp_ing_discard_i;
    end
  end

  // LIST UPDATE
  wire [QUEUES-1:0] pop_hot = (commit_pop_q ? (8'd1 << commit_queue_q) : 8'd0) |
      (cancel ? (8'd1 << cancel_queue) : 8'd0);
  wire [QUEUES-1:0] commit_hot = commit_q ? (8'd1 << commit_queue_q) : 8'd0;
  wire [QUEUES-1:0] push_hot = job_push ? (8'd1 << job_queue) : 8'd0;
  wire [PTR_W+2:0] push_index = {job_queue, tail_q[job_queue]};
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < QUEUES; index = index + 1) begin
        head_q[index]     <= {PTR_W{1'b0}};
        tail_q[index]     <= {PTR_W{1'b0}};
        count_q[index]    <= 4'd0;
        received_q[index] <= 8'd0;
      end
      for (index = 0; index < ENTRIES; index = index + 1) begin
        slot_q[index] <= 3'd0;
        jtag_q[index] <= 8'd0;
        jc_q[index]   <= 8'd0;
      end
    end else begin
      for (index = 0; index < QUEUES; index = index + 1) begin
        if (pop_hot[index]) begin
          head_q[index]     <= (head_q[index] == PTR_LAST) ? {PTR_W{1'b0}} :
              head_q[index] + {{(PTR_W - 1) {1'b0}}, 1'b1};
          received_q[index] <= 8'd0;
        end else if (commit_hot[index]) begin
          received_q[index] <= commit_next_q;
        end
        if (push_hot[index]) begin
          tail_q[index] <= (tail_q[index] == PTR_LAST) ? {PTR_W{1'b0}} :
              tail_q[index] + {{(PTR_W - 1) {1'b0}}, 1'b1};
        end
        count_q[index] <= count_q[index] + {3'd0, push_hot[index]} - {3'd0, pop_hot[index]};
      end
      if (job_push) begin
        slot_q[push_index] <= job_id_q[2:0];
        jtag_q[push_index] <= job_tag_q;
        jc_q[push_index]   <= job_sched_q;
      end
    end
  end

  // DRAIN UPDATE
  wire drop_done = (state_q == ST_DROP) && last_fire;
  wire [15:0] drop_count = drain_count_q[cur_drain_q];
  wire [15:0] drop_left = (drop_count == COUNT_FOREVER) ? COUNT_FOREVER : drop_count - 16'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q   <= {DRAINS{1'b0}};
      drain_pending_q <= {DRAINS{1'b0}};
      for (index = 0; index < DRAINS; index = index + 1) begin
        drain_tag_q[index]   <= 8'd0;
        drain_count_q[index] <= 16'd0;
      end
    end else begin
      if (drop_done) begin
        drain_count_q[cur_drain_q] <= drop_left;
        if ((drop_left == 16'd0) || drain_pending_q[cur_drain_q]) begin
          drain_valid_q[cur_drain_q]   <= 1'b0;
          drain_pending_q[cur_drain_q] <= 1'b0;
        end
      end
      if (mz_dsp_ing_drain_clear_i && drain_valid_q[mz_dsp_ing_drain_index_i]) begin
        if ((state_q == ST_DROP) && (cur_drain_q == mz_dsp_ing_drain_index_i) && !drop_done) begin
          drain_pending_q[mz_dsp_ing_drain_index_i] <= 1'b1;
        end else begin
          drain_valid_q[mz_dsp_ing_drain_index_i] <= 1'b0;
        end
      end
      if (alloc && free_pick[3] && !((alloc_count == 16'd0))) begin
        drain_valid_q[free_pick[2:0]]   <= 1'b1;
        drain_pending_q[free_pick[2:0]] <= 1'b0;
        drain_tag_q[free_pick[2:0]]     <= alloc_tag;
        drain_count_q[free_pick[2:0]]   <= alloc_count;
      end
    end
  end

  // OUTPUTS
  // Beats pass through a two-entry FIFO whose ready is a register, so the port's ready and the
  // transposer enables behind it are timed from flops. The next packet is matched only once the
  // FIFO has drained, because the parameters and buffer of the packet in it stay in prm_q and buf_q.
  wire streaming = (state_q == ST_STREAM);
  wire dropping = (state_q == ST_DROP) || (state_q == ST_DISCARD);
  wire skid_ready;
  wire [1:0] skid_count;
  wire [512:0] skid_word;

  assign skid_empty = (skid_count == 2'd0);

  mz_fifo #(
      .DEPTH(2),
      .WIDTH(513)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(streaming && s_axis_llr_tvalid),
      .push_ready(skid_ready),
      .push_data ({s_axis_llr_tlast, s_axis_llr_tdata}),
      .pop_valid (mz_dsp_ing_rx_valid_o),
      .pop_ready (mz_dsp_ing_rx_ready_i),
      .pop_data  (skid_word),
      .count     (skid_count)
  );

  assign s_axis_llr_tready = dropping || (streaming && skid_ready);
  assign mz_dsp_ing_rx_data_o = skid_word[511:0];
  assign mz_dsp_ing_rx_last_o = skid_word[512];
  assign mz_dsp_ing_rx_prm_o = prm_q;
  assign mz_dsp_ing_rx_buf_o = buf_q;
  assign mz_dsp_ing_rx_drop_o = abort_q[cur_queue_q];

  assign mz_dsp_ing_cbq_valid_o = (state_q == ST_CBQ);
  assign mz_dsp_ing_cbq_job_o = cur_job_q;
  assign mz_dsp_ing_cbq_cb_o = cur_cb_q;
  assign mz_dsp_ing_cbp_ready_o = (state_q == ST_CBP);

  assign mz_dsp_ing_claim_o = (state_q == ST_CBP) && mz_dsp_ing_cbp_valid_i;
  assign mz_dsp_ing_claim_buf_o = mz_dsp_ing_free_buf_i;
  assign mz_dsp_ing_claim_queue_o = cur_queue_q;
  assign mz_dsp_ing_claim_prm_o = mz_dsp_ing_cbp_prm_i;
  assign mz_dsp_ing_q0_wait_o = ((state_q == ST_MATCH) && live_pick[3] && (live_queue == 3'd0)) ||
      (((state_q == ST_CBQ) || (state_q == ST_CBP)) && (cur_queue_q == 3'd0));

  assign mz_dsp_ing_held_tag_o = tag_q;
  assign mz_dsp_ing_closed_o = closed;
  assign mz_dsp_ing_idle_o = ((state_q == ST_IDLE) || closed) && skid_empty;

endmodule
