// Formal harness of mz_dsp_sch: exclusive ownership of input buffers by engines.
module mz_dsp_sch_formal #(
    parameter NUM_ENGINES = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   claim,
    input wire [            2:0] claim_queue,
    input wire                   q0_wait,
    input wire                   done_valid,
    input wire [            2:0] done_buf,
    input wire [            7:0] abort,
    input wire [NUM_ENGINES-1:0] cmd_ready,
    input wire [NUM_ENGINES-1:0] res_fire
);

  localparam ENGINES = NUM_ENGINES;
  localparam BUFFERS = 2 * NUM_ENGINES;
  localparam CBP_W = 464;

  wire                     free_any;
  wire                     free_low;
  wire [              2:0] free_buf;
  wire [      ENGINES-1:0] cmd_valid;
  wire [ENGINES*CBP_W-1:0] eng_prm;
  wire [      ENGINES-1:0] eng_abort;
  wire [    ENGINES*3-1:0] eng_buf;
  wire [      BUFFERS-1:0] buf_run;
  wire [    BUFFERS*2-1:0] buf_eng;
  wire                     drop_valid;
  wire [              5:0] drop_job;
  wire [              7:0] drop_cb;
  wire                     idle;

  mz_dsp_sch #(
      .NUM_ENGINES(NUM_ENGINES),
      .CBP_W      (CBP_W)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_dsp_sch_claim_i      (claim),
      .mz_dsp_sch_claim_buf_i  (free_buf),
      .mz_dsp_sch_claim_queue_i(claim_queue),
      .mz_dsp_sch_claim_prm_i  ({CBP_W{1'b0}}),
      .mz_dsp_sch_q0_wait_i    (q0_wait),
      .mz_dsp_sch_free_any_o   (free_any),
      .mz_dsp_sch_free_low_o   (free_low),
      .mz_dsp_sch_free_buf_o   (free_buf),
      .mz_dsp_sch_done_valid_i (done_valid),
      .mz_dsp_sch_done_buf_i   (done_buf),
      .mz_dsp_sch_abort_i      (abort),
      .mz_dsp_sch_cmd_valid_o  (cmd_valid),
      .mz_dsp_sch_cmd_ready_i  (cmd_ready),
      .mz_dsp_sch_eng_prm_o    (eng_prm),
      .mz_dsp_sch_eng_abort_o  (eng_abort),
      .mz_dsp_sch_eng_buf_o    (eng_buf),
      .mz_dsp_sch_res_fire_i   (res_fire),
      .mz_dsp_sch_buf_run_o    (buf_run),
      .mz_dsp_sch_buf_eng_o    (buf_eng),
      .mz_dsp_sch_drop_valid_o (drop_valid),
      .mz_dsp_sch_drop_job_o   (drop_job),
      .mz_dsp_sch_drop_cb_o    (drop_cb),
      .mz_dsp_sch_idle_o       (idle)
  );

  // RESET
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // ENVIRONMENT
  // The ingress claims the offered buffer, rate recovery finishes only a buffer it is filling, and
  // an engine returns a result only for a command it took.
  // Buffer vectors are eight wide so that any three-bit index is in range.
  reg [7:0] rx_q;  // claimed and not yet done
  reg [7:0] ready_q;  // done and not yet started
  reg [7:0] started_q;  // started since its claim
  wire [7:0] run_wide = {{(8 - BUFFERS) {1'b0}}, buf_run};
  wire [15:0] eng_wide = {{(16 - 2 * BUFFERS) {1'b0}}, buf_eng};
  reg [ENGINES-1:0] busy_q;  // command taken, result not yet returned
  reg [ENGINES-1:0] cmd_valid_q;
  integer index;

  always @(*) begin
    if (claim) begin
      assume(free_any);
      assume(claim_queue == 3'd0 || free_low);
    end
    if (done_valid) begin
      assume(done_buf < BUFFERS);
      assume(rx_q[done_buf]);
    end
    for (index = 0; index < ENGINES; index = index + 1) begin
      if (res_fire[index]) begin
        assume(busy_q[index]);
      end
    end
  end

  // GRANTS
  // A grant is a command that rises, and it names the buffer in eng_buf.
  wire [ENGINES-1:0] grant = cmd_valid & ~cmd_valid_q;
  wire [ENGINES-1:0] active = cmd_valid | busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_q        <= 8'd0;
      ready_q     <= 8'd0;
      started_q   <= 8'd0;
      busy_q      <= {ENGINES{1'b0}};
      cmd_valid_q <= {ENGINES{1'b0}};
    end else begin
      cmd_valid_q <= cmd_valid;
      for (index = 0; index < ENGINES; index = index + 1) begin
        if (cmd_valid[index] && cmd_ready[index]) begin
          busy_q[index] <= 1'b1;
        end else if (res_fire[index]) begin
          busy_q[index] <= 1'b0;
        end
        if (grant[index]) begin
          ready_q[eng_buf[index*3+:3]]   <= 1'b0;
          started_q[eng_buf[index*3+:3]] <= 1'b1;
        end
      end
      if (done_valid) begin
        rx_q[done_buf]    <= 1'b0;
        ready_q[done_buf] <= 1'b1;
      end
      if (claim) begin
        rx_q[free_buf]      <= 1'b1;
        ready_q[free_buf]   <= 1'b0;
        started_q[free_buf] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  reg [3:0] grants;

  always @(*) begin
    grants = 4'd0;
    for (index = 0; index < ENGINES; index = index + 1) begin
      grants = grants + grant[index];
    end
    if (rst_n) begin
      assert(grants <= 4'd1);
      if (claim) begin
        assert(free_buf < BUFFERS && !rx_q[free_buf] && !run_wide[free_buf]);
      end
    end
  end

  genvar engine;
  genvar peer;
  genvar buffer;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      wire [2:0] owned_buf = eng_buf[engine*3+:3];

      always @(*) begin
        if (rst_n && grant[engine]) begin
          assert(ready_q[owned_buf] && !started_q[owned_buf]);
        end
        if (rst_n && active[engine]) begin
          assert(owned_buf < BUFFERS);
          assert(run_wide[owned_buf]);
          assert(eng_wide[owned_buf*2+:2] == engine);
        end
      end

      for (peer = 0; peer < ENGINES; peer = peer + 1) begin : g_peer
        if (peer != engine) begin : g_other
          always @(*) begin
            if (rst_n && active[engine] && active[peer]) begin
              assert(eng_buf[peer*3+:3] != owned_buf);
            end
          end
        end
      end
    end

    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire [ENGINES-1:0] holder;

      for (peer = 0; peer < ENGINES; peer = peer + 1) begin : g_holder
        assign holder[peer] = active[peer] && (eng_buf[peer*3+:3] == buffer);
      end

      always @(*) begin
        if (rst_n && buf_run[buffer]) begin
          assert(|holder);
        end
      end
    end
  endgenerate

endmodule
