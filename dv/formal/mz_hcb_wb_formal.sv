// Formal harness of mz_hcb_wb: the count of combined beats taken without a write request.
module mz_hcb_wb_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        open_valid,
    input wire        open_harq,
    input wire        open_keep,
    input wire [63:0] open_addr,
    input wire [15:0] open_bytes,
    input wire [ 5:0] open_job,
    input wire [ 7:0] open_cb,
    input wire        beat_valid,
    input wire        beat_first,
    input wire        beat_close,
    input wire        beat_final,
    input wire        beat_rd_err,
    input wire        wrreq_ready,
    input wire        wr_ready,
    input wire        wrrsp_valid,
    input wire [15:0] wrrsp_tag,
    input wire        wrrsp_err,
    input wire        hz_ready
);

  localparam [6:0] UNREQ_MAX = 7'd64;  // one staging FIFO of write-back beats

  wire         open_ready;
  wire         beat_ready;
  wire         wrreq_valid;
  wire [ 63:0] wrreq_addr;
  wire [ 15:0] wrreq_beats;
  wire [ 15:0] wrreq_tag;
  wire         wrreq_last;
  wire         wr_valid;
  wire [511:0] wr_data;
  wire         hz_valid;
  wire [ 63:0] hz_addr;
  wire [ 15:0] hz_bytes;
  wire [ 15:0] hz_tag;
  wire         event_valid;
  wire [  5:0] event_job;
  wire [  7:0] event_cb;
  wire         event_rd_err;
  wire         event_wr_err;
  wire         idle;

  mz_hcb_wb u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_hcb_wb_open_valid_i  (open_valid),
      .mz_hcb_wb_open_ready_o  (open_ready),
      .mz_hcb_wb_open_harq_i   (open_harq),
      .mz_hcb_wb_open_keep_i   (open_keep),
      .mz_hcb_wb_open_addr_i   (open_addr),
      .mz_hcb_wb_open_bytes_i  (open_bytes),
      .mz_hcb_wb_open_job_i    (open_job),
      .mz_hcb_wb_open_cb_i     (open_cb),
      .mz_hcb_wb_beat_valid_i  (beat_valid),
      .mz_hcb_wb_beat_ready_o  (beat_ready),
      .mz_hcb_wb_beat_data_i   (512'd0),
      .mz_hcb_wb_beat_first_i  (beat_first),
      .mz_hcb_wb_beat_close_i  (beat_close),
      .mz_hcb_wb_beat_final_i  (beat_final),
      .mz_hcb_wb_beat_rd_err_i (beat_rd_err),
      .mz_hcb_wb_wrreq_valid_o (wrreq_valid),
      .mz_hcb_wb_wrreq_ready_i (wrreq_ready),
      .mz_hcb_wb_wrreq_addr_o  (wrreq_addr),
      .mz_hcb_wb_wrreq_beats_o (wrreq_beats),
      .mz_hcb_wb_wrreq_tag_o   (wrreq_tag),
      .mz_hcb_wb_wrreq_last_o  (wrreq_last),
      .mz_hcb_wb_wr_valid_o    (wr_valid),
      .mz_hcb_wb_wr_ready_i    (wr_ready),
      .mz_hcb_wb_wr_data_o     (wr_data),
      .mz_hcb_wb_wrrsp_valid_i (wrrsp_valid),
      .mz_hcb_wb_wrrsp_tag_i   (wrrsp_tag),
      .mz_hcb_wb_wrrsp_err_i   (wrrsp_err),
      .mz_hcb_wb_hz_valid_o    (hz_valid),
      .mz_hcb_wb_hz_ready_i    (hz_ready),
      .mz_hcb_wb_hz_addr_o     (hz_addr),
      .mz_hcb_wb_hz_bytes_o    (hz_bytes),
      .mz_hcb_wb_hz_tag_o      (hz_tag),
      .mz_hcb_wb_event_valid_o (event_valid),
      .mz_hcb_wb_event_job_o   (event_job),
      .mz_hcb_wb_event_cb_o    (event_cb),
      .mz_hcb_wb_event_rd_err_o(event_rd_err),
      .mz_hcb_wb_event_wr_err_o(event_wr_err),
      .mz_hcb_wb_idle_o        (idle)
  );

  wire beat_fire = beat_valid && beat_ready;

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // WALK FRAMING
  // The combiner flags the first beat of a walk and closes it on its last, and a walk begins only
  // after the previous one has closed. Everything else, the DMA side included, is free.
  reg in_walk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_walk_q <= 1'b0;
    end else if (beat_fire) begin
      in_walk_q <= !beat_close;
    end
  end

  always @(*) begin
    if (beat_valid) begin
      assume(beat_first == !in_walk_q);
    end
  end

  // INTERNALS
  // Connected by the proof script to the write-back's own registers.
  (* keep *) wire [6:0] probe_unreq;
  (* keep *) wire [6:0] probe_staged;
  (* keep *) wire       probe_settle;
  (* keep *) wire       probe_closed;

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      assert(probe_unreq <= UNREQ_MAX);
      assert(probe_staged <= UNREQ_MAX);

      // helpers
      assert(!probe_settle || probe_unreq == 7'd1);
      assert(!in_walk_q || !probe_closed);
      assert(in_walk_q || probe_closed || probe_unreq == 7'd0);
    end
  end

endmodule
