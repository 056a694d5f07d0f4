// Handshake, read-room, preemption, abort and code-word buffer assertions for mz_enc.
module mz_enc_checker (
    input logic         clk,
    input logic         rst_n,
    // DMA READ CLIENT
    input logic         rdreq_valid,
    input logic         rdreq_ready,
    input logic [ 63:0] rdreq_addr,
    input logic [ 15:0] rdreq_beats,
    input logic         rdreq_first,
    input logic         rd_valid,
    input logic         rd_ready,
    // CODE-WORD BUFFERS
    input logic         cw_wr_en,
    input logic         cw_wr_buf,
    input logic [  6:0] cw_wr_col,
    input logic [  1:0] cw_free,
    // HEADERS
    input logic         cb_valid,
    input logic         cb_ready,
    input logic         cb_buf,
    input logic         cb_skip,
    input logic         cb_end,
    input logic         cb_first,
    input logic         cb_last,
    input logic         cb_bg,
    input logic [221:0] cb_fields,
    // JOB EVENTS
    input logic         job_encode,
    input logic [  5:0] job_id,
    input logic [  7:0] abort,
    // INTERNALS
    input logic [  5:0] read_reserved,
    input logic [  1:0] running,
    input logic [  5:0] running_job,
    input logic [  2:0] flight_count,
    input logic [  1:0] flight_head,
    input logic [  1:0] flight_tail,
    input logic [  3:0] flight_first,
    input logic [  3:0] flight_valid,
    input logic         load_take,
    input logic [225:0] load_cmd,
    input logic         desc_read,
    input logic [  5:0] desc_job,
    input logic         job_start,
    input logic         load_payload,
    input logic [  5:0] load_window,
    input logic [ 31:0] flight_jobs,
    input logic         load_busy,
    input logic         load_cur_slot,
    input logic [  5:0] load_cur_job
);

  logic hdr_fire;
  logic block_fire;

  assign hdr_fire   = cb_valid && cb_ready;
  assign block_fire = hdr_fire && !cb_skip;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rdreq_valid && !cw_wr_en && !cb_valid)
  else mz_check_pkg::fail("enc: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rdreq_valid, rd_ready, cw_wr_en, cb_valid}
  ))
  else mz_check_pkg::fail("enc: a_known_controls");

  // READS
  a_rdreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid && !rdreq_ready |=> rdreq_valid && $stable(
      {rdreq_addr, rdreq_beats}
  ))
  else mz_check_pkg::fail("enc: a_rdreq_hold");

  a_rdreq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdreq_valid |-> (rdreq_addr[5:0] == 6'd0) && (rdreq_beats >= 16'd1) &&
      (rdreq_beats <= 16'd18) && !rdreq_first)
  else mz_check_pkg::fail("enc: a_rdreq_shape");

  // The shared read data path is never held: every beat asked for has a place.
  a_rd_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_ready)
  else mz_check_pkg::fail("enc: a_rd_taken");

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_reserved <= 6'd32)
  else mz_check_pkg::fail("enc: a_read_room");

  // PREEMPTION
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count <= 3'd4)
  else mz_check_pkg::fail("enc: a_flight_bound");

  // The one-hot head, the tail and the valid entries follow the head pointer and the count
  logic [3:0] flight_span;

  always_comb begin
    for (int position = 0; position < 4; position++) begin
      flight_span[position] = ({1'b0, 2'(position - flight_head)} < flight_count);
    end
  end

  a_flight_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flight_first == (4'd1 << flight_head)) && (flight_tail == flight_head + flight_count[1:0]) &&
      (flight_valid == flight_span))
  else mz_check_pkg::fail("enc: a_flight_order");

  // From a queue-0 job event to the first block of that job, the loader begins at most one
  // scheduled block of queues 1 to 7, of the job in slot 0 or of the one before it, whose blocks
  // overlap. A block that CBGTI leaves out passes for the CRCs alone and is not counted. An abort
  // of either job ends the count, since an aborted job ends by its own rule below.
  logic       watch_q;
  logic [5:0] watch_running_q;
  logic [5:0] watch_urgent_q;
  logic [2:0] watch_begun_q;
  logic       watch_end;
  logic       load_skip;
  logic       load_slot;
  logic [5:0] load_job;

  localparam int C_SLOT = 203;  // fields of a loader command word
  localparam int C_CB = 206;
  localparam int C_JOB = 214;
  localparam int C_SKIP = 220;
  localparam int C_NOSCHED = 225;

  assign load_skip = load_cmd[C_SKIP];
  assign load_slot = load_cmd[C_SLOT];
  assign load_job  = load_cmd[C_JOB+:6];

  assign watch_end = (load_take && (load_job == watch_urgent_q)) ||
      abort[watch_running_q[5:3]] || abort[watch_urgent_q[5:3]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q         <= 1'b0;
      watch_running_q <= 6'd0;
      watch_urgent_q  <= 6'd0;
      watch_begun_q   <= 3'd0;
    end else if (!watch_q) begin
      if (job_encode && (job_id[5:3] == 3'd0) && !running[1]) begin
        watch_q         <= 1'b1;
        watch_running_q <= running_job;
        watch_urgent_q  <= job_id;
        watch_begun_q   <= 3'd0;
      end
    end else if (watch_end) begin
      watch_q <= 1'b0;
    end else if (load_take && !load_skip && !load_slot && !load_cmd[C_NOSCHED] &&
                 (watch_begun_q != 3'd7)) begin
      watch_begun_q <= watch_begun_q + 3'd1;
    end
  end

  a_preempt_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) watch_q |-> watch_begun_q <= 3'd1)
  else mz_check_pkg::fail("enc: a_preempt_one_block");

  // ABORT
  // Once its queue is aborted, a job writes only the blocks that the loader had begun, and its skip
  // comes at the first block not begun. Blocks are begun in index order, so the count of a job's
  // blocks begun is the index after its last begun block.
  logic [7:0] begun_q[64];
  logic [5:0] hdr_job;
  logic [7:0] hdr_cb;

  assign hdr_job = cb_fields[221:216];
  assign hdr_cb  = cb_fields[215:208];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < 64; j++) begin
        begun_q[j] <= 8'd0;
      end
    end else begin
      if (job_encode) begin
        begun_q[job_id] <= 8'd0;
      end
      if (load_take && !load_skip) begin
        begun_q[load_job] <= load_cmd[C_CB+:8] + 8'd1;
      end
    end
  end

  a_abort_no_begin :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take && !load_skip |-> !abort[load_job[5:3]])
  else mz_check_pkg::fail("enc: a_abort_no_begin");

  a_block_begun :
  assert property (@(posedge clk) disable iff (!rst_n) block_fire |-> hdr_cb < begun_q[hdr_job])
  else mz_check_pkg::fail("enc: a_block_begun");

  a_abort_skip_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_fire && cb_skip && !cb_end |-> hdr_cb == begun_q[hdr_job])
  else mz_check_pkg::fail("enc: a_abort_skip_boundary");

  // OVERLAP
  // Blocks of two jobs of one slot in the loader at once: one in progress or waiting in its FIFO,
  // and one of another job waiting behind it. Commands wait in the FIFO in the scheduler's order.
  logic [1:0] overlap;

  always_comb begin
    overlap = 2'b00;
    for (int a = 0; a < 4; a++) begin
      if (flight_jobs[a*8+7] && load_busy && (flight_jobs[a*8+6] == load_cur_slot) &&
          (flight_jobs[a*8+:6] != load_cur_job)) begin
        overlap[load_cur_slot] = 1'b1;
      end
      for (int b = 0; b < a; b++) begin
        if (flight_jobs[a*8+7] && flight_jobs[b*8+7] &&
            (flight_jobs[a*8+6] == flight_jobs[b*8+6]) &&
            (flight_jobs[a*8+:6] != flight_jobs[b*8+:6])) begin
          overlap[flight_jobs[a*8+6]] = 1'b1;
        end
      end
    end
  end

  c_overlap_low : cover property (@(posedge clk) disable iff (!rst_n) overlap[0]);
  c_overlap_zero : cover property (@(posedge clk) disable iff (!rst_n) overlap[1]);

  // HEADERS
  a_cb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && !cb_ready |=>
      cb_valid && $stable(
      {cb_buf, cb_skip, cb_first, cb_last, cb_bg, cb_fields}
  ))
  else mz_check_pkg::fail("enc: a_cb_hold");

  a_skip_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) cb_valid && cb_skip |-> cb_last)
  else mz_check_pkg::fail("enc: a_skip_ends_job");

  // A job ends without a code word and not aborted only at its last block, which it has begun
  a_end_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && cb_end |-> cb_skip && (hdr_cb + 8'd1 == begun_q[hdr_job]))
  else mz_check_pkg::fail("enc: a_end_at_last");

  // CODE-WORD BUFFERS
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) cw_wr_en |-> cw_free[cw_wr_buf])
  else mz_check_pkg::fail("enc: a_write_free");

  a_write_col :
  assert property (@(posedge clk) disable iff (!rst_n) cw_wr_en |-> cw_wr_col < 7'd66)
  else mz_check_pkg::fail("enc: a_write_col");

  // A buffer stays free from its release by RMT to the header that hands it over.
  a_free_until_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_free[0] && !(block_fire && !cb_buf) |=> cw_free[0])
  else mz_check_pkg::fail("enc: a_free_until_header");

  a_free_until_header_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_free[1] && !(block_fire && cb_buf) |=> cw_free[1])
  else mz_check_pkg::fail("enc: a_free_until_header_1");

  // One block at a time: a buffer takes the columns of one code word, its header follows them,
  // and the other buffer is not written while a block is half written.
  logic [6:0] written_q[0:1];
  logic [6:0] written_full;

  assign written_full = cb_bg ? 7'd50 : 7'd66;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q[0] <= 7'd0;
      written_q[1] <= 7'd0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (block_fire && (cb_buf == 1'(b))) begin
          written_q[b] <= 7'd0;
        end else if (cw_wr_en && (cw_wr_buf == 1'(b))) begin
          written_q[b] <= written_q[b] + 7'd1;
        end
      end
    end
  end

  a_one_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_wr_en |-> (written_q[!cw_wr_buf] == 7'd0) || (written_q[!cw_wr_buf] >= 7'd50))
  else mz_check_pkg::fail("enc: a_one_block");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) cw_wr_en |-> (written_q[cw_wr_buf] < 7'd66))
  else mz_check_pkg::fail("enc: a_no_overwrite");

  a_header_after_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_valid && !cb_skip |-> (written_q[cb_buf] == written_full))
  else mz_check_pkg::fail("enc: a_header_after_columns");

  // DESCRIPTOR READS
  // The scheduler keeps the descriptor of the slot it last loaded, so a job's descriptor is read
  // again only when a new job has started or another job was read in between.
  logic       desc_seen_q;
  logic [5:0] desc_last_job_q;
  logic       desc_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_seen_q     <= 1'b0;
      desc_last_job_q <= 6'd0;
      desc_start_q    <= 1'b0;
    end else if (desc_read) begin
      desc_seen_q     <= 1'b1;
      desc_last_job_q <= desc_job;
      desc_start_q    <= 1'b0;
    end else if (job_start) begin
      desc_start_q <= 1'b1;
    end
  end

  // The loader's byte window is cleared by draining, not by the block take, so it must be empty
  // whenever the loader is outside its payload state.
  a_window_empty_outside_payload :
  assert property (@(posedge clk) disable iff (!rst_n) !load_payload |-> load_window == 6'd0)
  else mz_check_pkg::fail("enc: a_window_empty_outside_payload");

  a_desc_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_read && desc_seen_q && (desc_job == desc_last_job_q) |-> desc_start_q)
  else mz_check_pkg::fail("enc: a_desc_read_once");
endmodule

bind mz_enc mz_enc_checker u_enc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rdreq_valid(mz_enc_rdreq_valid_o),
    .rdreq_ready(mz_dma_rdreq_ready_i),
    .rdreq_addr(mz_enc_rdreq_addr_o),
    .rdreq_beats(mz_enc_rdreq_beats_o),
    .rdreq_first(mz_enc_rdreq_first_o),
    .rd_valid(mz_dma_rd_valid_i),
    .rd_ready(mz_enc_rd_ready_o),
    .cw_wr_en(mz_enc_cw_wr_en_o),
    .cw_wr_buf(mz_enc_cw_wr_buf_o),
    .cw_wr_col(mz_enc_cw_wr_col_o),
    .cw_free(mz_rmt_cw_free_i),
    .cb_valid(mz_enc_cb_valid_o),
    .cb_ready(mz_rmt_cb_ready_i),
    .cb_buf(mz_enc_cb_buf_o),
    .cb_skip(mz_enc_cb_skip_o),
    .cb_end(mz_enc_cb_end_o),
    .cb_first(mz_enc_cb_first_o),
    .cb_last(mz_enc_cb_last_o),
    .cb_bg(mz_enc_cb_bg_o),
    .cb_fields({
      mz_enc_cb_job_o,
      mz_enc_cb_cb_o,
      mz_enc_cb_zc_o,
      mz_enc_cb_kp_o,
      mz_enc_cb_k_o,
      mz_enc_cb_ncb_o,
      mz_enc_cb_e_o,
      mz_enc_cb_qm_o,
      mz_enc_cb_rv_o,
      mz_enc_cb_out_addr_o,
      mz_enc_cb_bit_offset_o,
      mz_enc_cb_num_cb_o,
      mz_enc_cb_tb_crc_o,
      mz_enc_cb_in_rd_err_o
    }),
    .job_encode(u_jobs.is_encode),
    .job_id(mz_jfe_job_id_i),
    .abort(mz_jfe_abort_i),
    .read_reserved(u_rd.reserved_q),
    .running(u_jobs.active_q),
    .running_job(u_jobs.slot_job_q[0]),
    .flight_count(u_jobs.flight_count_q),
    .flight_head(u_jobs.flight_head_q),
    .flight_tail(u_jobs.flight_tail_q),
    .flight_first(u_jobs.flight_first_q),
    .flight_valid(u_jobs.flight_valid_q),
    .load_take(u_load.block_take || (u_load.cmd_take && u_load.cmd_skip)),
    .load_cmd(u_load.cmd),
    .desc_read(u_jobs.desc_read),
    .desc_job(u_jobs.desc_job),
    .job_start(u_jobs.start_new),
    .load_payload(u_load.state_q == u_load.LD_PAYLOAD),
    .load_window(u_load.window_count_q),
    .flight_jobs(u_jobs.flight_jobs),
    .load_busy((u_load.state_q != u_load.LD_IDLE) && (u_load.state_q != u_load.LD_DRAIN) &&
               !u_load.cur_skip),
    .load_cur_slot(u_load.cur_slot),
    .load_cur_job(u_load.cur_q[214+:6])
);
