// HARQ write-back: staging, write requests, hazard entries and per-block response tracking.
module mz_hcb_wb (
    input  wire         clk,
    input  wire         rst_n,
    // WALK START OF A BLOCK
    input  wire         mz_hcb_wb_open_valid_i,
    output wire         mz_hcb_wb_open_ready_o,
    input  wire         mz_hcb_wb_open_harq_i,
    input  wire         mz_hcb_wb_open_keep_i,    // with harq: combine but write nothing
    input  wire [ 63:0] mz_hcb_wb_open_addr_i,
    input  wire [ 15:0] mz_hcb_wb_open_bytes_i,   // stride
    input  wire [  5:0] mz_hcb_wb_open_job_i,
    input  wire [  7:0] mz_hcb_wb_open_cb_i,
    // COMBINED BEATS IN K ORDER
    input  wire         mz_hcb_wb_beat_valid_i,
    output wire         mz_hcb_wb_beat_ready_o,
    input  wire [511:0] mz_hcb_wb_beat_data_i,
    input  wire         mz_hcb_wb_beat_first_i,   // first beat of a walk
    input  wire         mz_hcb_wb_beat_close_i,   // last beat of a walk
    input  wire         mz_hcb_wb_beat_final_i,   // with close: no further walk of the block
    input  wire         mz_hcb_wb_beat_rd_err_i,  // with close
    // DMA WRITE CLIENT
    output reg          mz_hcb_wb_wrreq_valid_o,
    input  wire         mz_hcb_wb_wrreq_ready_i,
    output reg  [ 63:0] mz_hcb_wb_wrreq_addr_o,
    output reg  [ 15:0] mz_hcb_wb_wrreq_beats_o,
    output reg  [ 15:0] mz_hcb_wb_wrreq_tag_o,
    output reg          mz_hcb_wb_wrreq_last_o,
    output wire         mz_hcb_wb_wr_valid_o,
    input  wire         mz_hcb_wb_wr_ready_i,
    output wire [511:0] mz_hcb_wb_wr_data_o,
    input  wire         mz_hcb_wb_wrrsp_valid_i,
    input  wire [ 15:0] mz_hcb_wb_wrrsp_tag_i,
    input  wire         mz_hcb_wb_wrrsp_err_i,
    // HAZARD ENTRY
    output wire         mz_hcb_wb_hz_valid_o,
    input  wire         mz_hcb_wb_hz_ready_i,
    output wire [ 63:0] mz_hcb_wb_hz_addr_o,
    output wire [ 15:0] mz_hcb_wb_hz_bytes_o,
    output wire [ 15:0] mz_hcb_wb_hz_tag_o,
    // WRITE-BACK EVENTS
    output reg          mz_hcb_wb_event_valid_o,
    output reg  [  5:0] mz_hcb_wb_event_job_o,
    output reg  [  7:0] mz_hcb_wb_event_cb_o,
    output reg          mz_hcb_wb_event_rd_err_o,
    output reg          mz_hcb_wb_event_wr_err_o,
    output wire         mz_hcb_wb_idle_o
);

  localparam BLOCKS = 4;
  localparam [6:0] BURST = 7'd32;

  // BLOCK QUEUE
  // Entries are opened at walk start in walk order. The request builder and the responses each
  // work on the oldest entry that still needs them, so one order serves both.
  reg  [ 5:0] job_q      [0:BLOCKS-1];
  reg  [ 7:0] cb_q       [0:BLOCKS-1];
  reg  [63:0] addr_q     [0:BLOCKS-1];
  reg  [47:0] addr_next_q[0:BLOCKS-1];  // addr_q[63:16] + 1
  reg  [ 5:0] reqs_q     [0:BLOCKS-1];
  reg  [ 5:0] rsps_q     [0:BLOCKS-1];
  reg         issued_q   [0:BLOCKS-1];  // the last request is built
  reg         rd_err_q   [0:BLOCKS-1];
  reg         wr_err_q   [0:BLOCKS-1];
  reg         keep_q     [0:BLOCKS-1];  // no requests, done when its walk closes
  reg  [ 1:0] alloc_ptr_q;
  reg  [ 1:0] req_ptr_q;
  reg  [ 1:0] head_ptr_q;
  reg  [ 2:0] used_q;

  wire        full = (used_q == BLOCKS[2:0]);
  wire        head_done = (used_q != 3'd0) && issued_q[head_ptr_q] &&
      (rsps_q[head_ptr_q] == reqs_q[head_ptr_q]);
  wire [15:0] open_tag = {2'b00, mz_hcb_wb_open_job_i, mz_hcb_wb_open_cb_i};

  // Blocks without write-back report at once, in a cycle the queue head leaves free. A block
  // with keep takes a queue entry, so that its event follows its walk, but no hazard entry.
  assign mz_hcb_wb_hz_valid_o = mz_hcb_wb_open_valid_i && mz_hcb_wb_open_harq_i &&
      !mz_hcb_wb_open_keep_i && !full;
  assign mz_hcb_wb_hz_addr_o = mz_hcb_wb_open_addr_i;
  assign mz_hcb_wb_hz_bytes_o = mz_hcb_wb_open_bytes_i;
  assign mz_hcb_wb_hz_tag_o = open_tag;
  assign mz_hcb_wb_open_ready_o = mz_hcb_wb_open_harq_i ?
      (!full && (mz_hcb_wb_open_keep_i || mz_hcb_wb_hz_ready_i)) : !head_done;

  wire open_fire = mz_hcb_wb_open_valid_i && mz_hcb_wb_open_ready_o;
  wire open_entry = open_fire && mz_hcb_wb_open_harq_i;
  wire open_event = open_fire && !mz_hcb_wb_open_harq_i;

  // STAGING
  wire       stage_ready;
  wire       stage_valid;
  wire [6:0] stage_count;
  reg  [6:0] unreq_q;  // beats taken but not yet in a request, at most 64
  reg [15:0] unreq_offset_q;  // area offset of the first unrequested beat
  reg [63:0] req_addr_q;
  reg        settle_q;  // req_addr_q is a cycle behind a walk's first beat
  reg        closed_q;  // the unrequested beats end a walk
  reg        final_q;

  // The DMA write staging takes beats ahead of their requests, so while the outstanding-write
  // limit holds the requests back the unrequested count could outgrow this FIFO and wrap. At 64
  // a beat is taken only when a request issues in the same cycle (settle_q is low by then).
  wire       unreq_room = !unreq_q[6] || !mz_hcb_wb_wrreq_valid_o;
  wire       take_beat = !closed_q && unreq_room;

  // KEPT WALKS
  // Beats of a block with keep are dropped here. They wait like any beat until the walk before
  // has all its requests, so that the request pointer names the block they belong to. The flag
  // is held from the first beat, so an entry opened during the walk cannot change it.
  reg        walk_keep_q;
  wire       keep_walk = mz_hcb_wb_beat_first_i ? keep_q[req_ptr_q] : walk_keep_q;

  assign mz_hcb_wb_beat_ready_o = keep_walk ? !closed_q : (stage_ready && take_beat);

  wire beat_taken = mz_hcb_wb_beat_valid_i && mz_hcb_wb_beat_ready_o;
  wire beat_fire = beat_taken && !keep_walk;
  wire keep_close = beat_taken && keep_walk && mz_hcb_wb_beat_close_i && mz_hcb_wb_beat_final_i;

  mz_fifo #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_hcb_wb_beat_valid_i && take_beat && !keep_walk),
      .push_ready(stage_ready),
      .push_data (mz_hcb_wb_beat_data_i),
      .pop_valid (stage_valid),
      .pop_ready (mz_hcb_wb_wr_ready_i),
      .pop_data  (mz_hcb_wb_wr_data_o),
      .count     (stage_count)
  );

  assign mz_hcb_wb_wr_valid_o = stage_valid;

  // REQUESTS
  wire [6:0] ask = (unreq_q < BURST) ? unreq_q : BURST;
  wire ask_all = (ask == unreq_q);
  // As on the read side, a request issues only while none is pending.
  wire issue = !mz_hcb_wb_wrreq_valid_o && !settle_q &&
      ((unreq_q >= BURST) || (closed_q && (unreq_q != 7'd0)));
  wire issue_last = issue && closed_q && ask_all;
  wire [63:0] req_base = addr_q[req_ptr_q];
  wire [16:0] low_sum = {1'b0, req_base[15:0]} + {1'b0, unreq_offset_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreq_q                 <= 7'd0;
      unreq_offset_q          <= 16'd0;
      req_addr_q              <= 64'd0;
      settle_q                <= 1'b0;
      walk_keep_q             <= 1'b0;
      closed_q                <= 1'b0;
      final_q                 <= 1'b0;
      mz_hcb_wb_wrreq_valid_o <= 1'b0;
      mz_hcb_wb_wrreq_addr_o  <= 64'd0;
      mz_hcb_wb_wrreq_beats_o <= 16'd0;
      mz_hcb_wb_wrreq_tag_o   <= 16'd0;
      mz_hcb_wb_wrreq_last_o  <= 1'b0;
    end else begin
      unreq_q <= unreq_q + {6'd0, beat_fire} - (issue ? ask : 7'd0);
      // Beats of a walk are consecutive from its area base, so only the first sets the offset.
      // It is staged only after the previous walk is fully requested, and a request never issues
      // in two cycles running, so the registered address sum is always current at an issue.
      req_addr_q <= {low_sum[16] ? addr_next_q[req_ptr_q] : req_base[63:16], low_sum[15:0]};
      settle_q   <= beat_fire && mz_hcb_wb_beat_first_i;
      if (beat_taken && mz_hcb_wb_beat_first_i) begin
        walk_keep_q <= keep_walk;
      end
      if (beat_fire && mz_hcb_wb_beat_first_i) begin
        unreq_offset_q <= 16'd0;
      end else if (issue) begin
        unreq_offset_q <= unreq_offset_q + {3'd0, ask, 6'd0};
      end
      if (beat_fire && mz_hcb_wb_beat_close_i) begin
        closed_q <= 1'b1;
        final_q  <= mz_hcb_wb_beat_final_i;
      end else if (issue_last) begin
        closed_q <= 1'b0;
      end

      if (issue) begin
        mz_hcb_wb_wrreq_valid_o <= 1'b1;
        mz_hcb_wb_wrreq_addr_o  <= req_addr_q;
        mz_hcb_wb_wrreq_beats_o <= {9'd0, ask};
        mz_hcb_wb_wrreq_tag_o   <= {2'b00, job_q[req_ptr_q], cb_q[req_ptr_q]};
        mz_hcb_wb_wrreq_last_o  <= issue_last && final_q;
      end else if (mz_hcb_wb_wrreq_ready_i) begin
        mz_hcb_wb_wrreq_valid_o <= 1'b0;
      end
    end
  end

  // QUEUE UPDATE
  // Responses of ID 8 return in issue order, so a response belongs to the oldest entry still
  // waiting. Entries of kept blocks never wait, so the search runs over the four entries from
  // the head.
  reg     [1:0] rsp_ptr;
  reg     [1:0] candidate;
  integer       step;
  integer       entry;

  always @(*) begin
    rsp_ptr = head_ptr_q + {1'b0, head_done};
    for (step = BLOCKS - 1; step >= 0; step = step - 1) begin
      candidate = head_ptr_q + step[1:0];
      if (!keep_q[candidate] && !(issued_q[candidate] && (rsps_q[candidate] == reqs_q[candidate])))
      begin
        rsp_ptr = candidate;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= 2'd0;
      req_ptr_q   <= 2'd0;
      head_ptr_q  <= 2'd0;
      used_q      <= 3'd0;
      for (entry = 0; entry < BLOCKS; entry = entry + 1) begin
        job_q[entry]    <= 6'd0;
        cb_q[entry]     <= 8'd0;
        addr_q[entry]   <= 64'd0;
        reqs_q[entry]   <= 6'd0;
        rsps_q[entry]   <= 6'd0;
        issued_q[entry] <= 1'b0;
        rd_err_q[entry] <= 1'b0;
        wr_err_q[entry] <= 1'b0;
        keep_q[entry]   <= 1'b0;
      end
    end else begin
      if (open_entry) begin
        job_q[alloc_ptr_q]    <= mz_hcb_wb_open_job_i;
        cb_q[alloc_ptr_q]     <= mz_hcb_wb_open_cb_i;
        addr_q[alloc_ptr_q]   <= mz_hcb_wb_open_addr_i;
        reqs_q[alloc_ptr_q]   <= 6'd0;
        rsps_q[alloc_ptr_q]   <= 6'd0;
        issued_q[alloc_ptr_q] <= 1'b0;
        rd_err_q[alloc_ptr_q] <= 1'b0;
        wr_err_q[alloc_ptr_q] <= 1'b0;
        keep_q[alloc_ptr_q]   <= mz_hcb_wb_open_keep_i;
        alloc_ptr_q           <= alloc_ptr_q + 2'd1;
      end
      if (beat_taken && mz_hcb_wb_beat_close_i && mz_hcb_wb_beat_final_i) begin
        rd_err_q[req_ptr_q] <= mz_hcb_wb_beat_rd_err_i;
      end
      if (keep_close) begin
        issued_q[req_ptr_q] <= 1'b1;
        req_ptr_q           <= req_ptr_q + 2'd1;
      end
      if (issue) begin
        reqs_q[req_ptr_q] <= reqs_q[req_ptr_q] + 6'd1;
        if (issue_last && final_q) begin
          issued_q[req_ptr_q] <= 1'b1;
          req_ptr_q           <= req_ptr_q + 2'd1;
        end
      end
      if (mz_hcb_wb_wrrsp_valid_i) begin
        rsps_q[rsp_ptr]   <= rsps_q[rsp_ptr] + 6'd1;
        wr_err_q[rsp_ptr] <= wr_err_q[rsp_ptr] || mz_hcb_wb_wrrsp_err_i;
      end
      if (head_done) begin
        head_ptr_q <= head_ptr_q + 2'd1;
      end
      used_q <= used_q + {2'd0, open_entry} - {2'd0, head_done};
    end
  end

  // AREA CARRY
  // The first beat of a block reaches staging several cycles after its walk opens, so the carry
  // value of each entry can follow its address a cycle late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < BLOCKS; entry = entry + 1) begin
        addr_next_q[entry] <= 48'd0;
      end
    end else begin
      for (entry = 0; entry < BLOCKS; entry = entry + 1) begin
        addr_next_q[entry] <= addr_q[entry][63:16] + 48'd1;
      end
    end
  end

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_hcb_wb_event_valid_o  <= 1'b0;
      mz_hcb_wb_event_job_o    <= 6'd0;
      mz_hcb_wb_event_cb_o     <= 8'd0;
      mz_hcb_wb_event_rd_err_o <= 1'b0;
      mz_hcb_wb_event_wr_err_o <= 1'b0;
    end else begin
      mz_hcb_wb_event_valid_o <= head_done || open_event;
      if (head_done) begin
        mz_hcb_wb_event_job_o    <= job_q[head_ptr_q];
        mz_hcb_wb_event_cb_o     <= cb_q[head_ptr_q];
        mz_hcb_wb_event_rd_err_o <= rd_err_q[head_ptr_q];
        mz_hcb_wb_event_wr_err_o <= wr_err_q[head_ptr_q];
      end else if (open_event) begin
        mz_hcb_wb_event_job_o    <= mz_hcb_wb_open_job_i;
        mz_hcb_wb_event_cb_o     <= mz_hcb_wb_open_cb_i;
        mz_hcb_wb_event_rd_err_o <= 1'b0;
        mz_hcb_wb_event_wr_err_o <= 1'b0;
      end
    end
  end

  assign mz_hcb_wb_idle_o = (used_q == 3'd0) && (stage_count == 7'd0) && (unreq_q == 7'd0) &&
      !mz_hcb_wb_wrreq_valid_o;

  wire unused = |mz_hcb_wb_wrrsp_tag_i;

endmodule
