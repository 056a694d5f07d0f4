`timescale 1ns / 1ps

module tb_mz_dec_engine #(
    parameter integer LANES  = 384,
    parameter integer HARQ_W = 8,
    parameter integer LLR_W  = 8
);

  localparam integer WORD_W = LANES * HARQ_W;
  localparam integer MAX_BITS = 68 * 384;
  localparam integer MAX_KP = 8448;
  localparam integer HB_W = 128;
  localparam integer FIGURES = 256;
  localparam integer ITER_BUDGET = 380;  // BG1, 46 layers, Zc = 384, one pass
  localparam integer ACCEPT_LIMIT = 64;
  localparam integer RESET_CYCLES = 3;
  localparam integer ABORT_LIMIT = 300;
  localparam integer LLR_MAX = (1 << (HARQ_W - 1)) - 1;

  localparam integer ACT_NONE = 0;
  localparam integer ACT_ABORT = 1;
  localparam integer ACT_ABORT_EARLY = 2;
  localparam integer ACT_RESET = 3;
  localparam integer ACT_RESET_LOAD = 4;
  localparam integer ACT_RESET_STREAM = 5;
  localparam integer ACT_ABORT_PASS = 6;
  localparam integer ACT_ABORT_SWITCH = 7;
  localparam integer ACT_ABORT_FALLBACK = 8;

  // MODEL
  import "DPI-C" function int mz_dpi_dec_reset();
  import "DPI-C" function int mz_dpi_dec_cfg(
    input int bg,
    input int zc,
    input int kp,
    input int crc_sel,
    input int max_iter,
    input int term_en,
    input int ed_en,
    input int ed_limit,
    input int t0,
    input int td,
    input int offset,
    input int cover_cols,
    input int harq_w,
    input int lanes
  );
  import "DPI-C" function int mz_dpi_dec_set_llr(
    input int n,
    input int value
  );
  import "DPI-C" function int mz_dpi_dec_run();
  import "DPI-C" function int mz_dpi_dec_hard(input int n);
  import "DPI-C" function int mz_dpi_dec_result(input int field);
  import "DPI-C" function int mz_dpi_dec_iter_start(input int i);
  import "DPI-C" function int mz_dpi_dec_iter_cycles(input int i);
  import "DPI-C" function int mz_dpi_dec_iter_last_write(input int i);
  import "DPI-C" function int mz_dpi_dec_iter_passed(input int i);
  import "DPI-C" function int mz_dpi_dec_soft(
    input int k,
    input int llr_w
  );

  // CLOCK AND RESET
  reg     clk = 1'b0;
  reg     rst_n;
  longint cycle = 0;

  always #1.302 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ENGINE PORTS
  reg               cmd_valid = 1'b0;
  wire              cmd_ready;
  reg               cmd_bg = 1'b0;
  reg  [       8:0] cmd_zc = 9'd2;
  reg  [      15:0] cmd_kp = 16'd0;
  reg  [       1:0] cmd_crc_sel = 2'd0;
  reg  [       7:0] cmd_max_iter = 8'd1;
  reg               cmd_term_en = 1'b0;
  reg               cmd_ed_en = 1'b0;
  reg  [       7:0] cmd_ed_limit = 8'd0;
  reg  [       9:0] cmd_t0 = 10'd0;
  reg  [       7:0] cmd_td = 8'd0;
  reg  [       2:0] cmd_offset = 3'd0;
  reg  [       6:0] cmd_cover_cols = 7'd0;
  reg               cmd_soft_en = 1'b0;
  reg  [      15:0] cmd_ncb = 16'd0;
  reg               abort = 1'b0;
  wire              ib_rd_en;
  wire [       8:0] ib_rd_addr;
  wire [WORD_W-1:0] ib_rd_data;
  wire              hb_valid;
  reg               hb_ready = 1'b0;
  wire [HB_W-1:0]   hb_data;
  wire [       7:0] hb_nbits;
  wire              hb_last;
  wire              so_valid;
  reg               so_ready = 1'b1;
  wire [     511:0] so_data;
  wire [      15:0] so_k;
  wire [       6:0] so_count;
  wire              so_last;
  wire              res_valid;
  reg               res_ready = 1'b0;
  wire              res_pass;
  wire              res_crc_ok;
  wire              res_syn_zero;
  wire              res_fallback;
  wire              res_aborted;
  wire [       7:0] res_iter;
  wire [       7:0] res_ed_iter;
  wire [      23:0] res_crc;
  wire [      31:0] res_app_writes;
  wire [      31:0] res_decided_sum;
  wire              iter_start;
  wire              iter_done;
  wire              busy;

  mz_dec_engine #(
      .LANES (LANES),
      .HARQ_W(HARQ_W),
      .LLR_W (LLR_W)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_eng_cmd_valid_i      (cmd_valid),
      .mz_eng_cmd_ready_o      (cmd_ready),
      .mz_eng_cmd_bg_i         (cmd_bg),
      .mz_eng_cmd_zc_i         (cmd_zc),
      .mz_eng_cmd_kp_i         (cmd_kp),
      .mz_eng_cmd_crc_sel_i    (cmd_crc_sel),
      .mz_eng_cmd_max_iter_i   (cmd_max_iter),
      .mz_eng_cmd_term_en_i    (cmd_term_en),
      .mz_eng_cmd_ed_en_i      (cmd_ed_en),
      .mz_eng_cmd_ed_limit_i   (cmd_ed_limit),
      .mz_eng_cmd_t0_i         (cmd_t0),
      .mz_eng_cmd_td_i         (cmd_td),
      .mz_eng_cmd_offset_i     (cmd_offset),
      .mz_eng_cmd_cover_cols_i (cmd_cover_cols),
      .mz_eng_cmd_soft_en_i    (cmd_soft_en),
      .mz_eng_cmd_ncb_i        (cmd_ncb),
      .mz_eng_abort_i          (abort),
      .mz_eng_ib_rd_en_o       (ib_rd_en),
      .mz_eng_ib_rd_addr_o     (ib_rd_addr),
      .mz_eng_ib_rd_data_i     (ib_rd_data),
      .mz_eng_hb_valid_o       (hb_valid),
      .mz_eng_hb_ready_i       (hb_ready),
      .mz_eng_hb_data_o        (hb_data),
      .mz_eng_hb_nbits_o       (hb_nbits),
      .mz_eng_hb_last_o        (hb_last),
      .mz_eng_so_valid_o       (so_valid),
      .mz_eng_so_ready_i       (so_ready),
      .mz_eng_so_data_o        (so_data),
      .mz_eng_so_k_o           (so_k),
      .mz_eng_so_count_o       (so_count),
      .mz_eng_so_last_o        (so_last),
      .mz_eng_res_valid_o      (res_valid),
      .mz_eng_res_ready_i      (res_ready),
      .mz_eng_res_pass_o       (res_pass),
      .mz_eng_res_crc_ok_o     (res_crc_ok),
      .mz_eng_res_syn_zero_o   (res_syn_zero),
      .mz_eng_res_fallback_o   (res_fallback),
      .mz_eng_res_aborted_o    (res_aborted),
      .mz_eng_res_iter_o       (res_iter),
      .mz_eng_res_ed_iter_o    (res_ed_iter),
      .mz_eng_res_crc_o        (res_crc),
      .mz_eng_res_app_writes_o (res_app_writes),
      .mz_eng_res_decided_sum_o(res_decided_sum),
      .mz_eng_iter_start_o     (iter_start),
      .mz_eng_iter_done_o      (iter_done),
      .mz_eng_busy_o           (busy)
  );

  bind mz_dec_engine mz_dec_engine_checker #(
      .LANES (LANES),
      .HARQ_W(HARQ_W)
  ) u_checker (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mz_eng_cmd_valid_i      (mz_eng_cmd_valid_i),
      .mz_eng_cmd_ready_o      (mz_eng_cmd_ready_o),
      .mz_eng_cmd_bg_i         (mz_eng_cmd_bg_i),
      .mz_eng_cmd_zc_i         (mz_eng_cmd_zc_i),
      .mz_eng_cmd_kp_i         (mz_eng_cmd_kp_i),
      .mz_eng_cmd_crc_sel_i    (mz_eng_cmd_crc_sel_i),
      .mz_eng_cmd_max_iter_i   (mz_eng_cmd_max_iter_i),
      .mz_eng_cmd_term_en_i    (mz_eng_cmd_term_en_i),
      .mz_eng_cmd_ed_en_i      (mz_eng_cmd_ed_en_i),
      .mz_eng_cmd_ed_limit_i   (mz_eng_cmd_ed_limit_i),
      .mz_eng_cmd_t0_i         (mz_eng_cmd_t0_i),
      .mz_eng_cmd_td_i         (mz_eng_cmd_td_i),
      .mz_eng_cmd_offset_i     (mz_eng_cmd_offset_i),
      .mz_eng_cmd_cover_cols_i (mz_eng_cmd_cover_cols_i),
      .mz_eng_abort_i          (mz_eng_abort_i),
      .mz_eng_ib_rd_en_o       (mz_eng_ib_rd_en_o),
      .mz_eng_ib_rd_addr_o     (mz_eng_ib_rd_addr_o),
      .mz_eng_ib_rd_data_i     (mz_eng_ib_rd_data_i),
      .mz_eng_hb_valid_o       (mz_eng_hb_valid_o),
      .mz_eng_hb_ready_i       (mz_eng_hb_ready_i),
      .mz_eng_hb_data_o        (mz_eng_hb_data_o),
      .mz_eng_hb_nbits_o       (mz_eng_hb_nbits_o),
      .mz_eng_hb_last_o        (mz_eng_hb_last_o),
      .mz_eng_res_valid_o      (mz_eng_res_valid_o),
      .mz_eng_res_ready_i      (mz_eng_res_ready_i),
      .mz_eng_res_pass_o       (mz_eng_res_pass_o),
      .mz_eng_res_crc_ok_o     (mz_eng_res_crc_ok_o),
      .mz_eng_res_syn_zero_o   (mz_eng_res_syn_zero_o),
      .mz_eng_res_fallback_o   (mz_eng_res_fallback_o),
      .mz_eng_res_aborted_o    (mz_eng_res_aborted_o),
      .mz_eng_res_iter_o       (mz_eng_res_iter_o),
      .mz_eng_res_ed_iter_o    (mz_eng_res_ed_iter_o),
      .mz_eng_res_crc_o        (mz_eng_res_crc_o),
      .mz_eng_res_app_writes_o (mz_eng_res_app_writes_o),
      .mz_eng_res_decided_sum_o(mz_eng_res_decided_sum_o),
      .mz_eng_iter_start_o     (mz_eng_iter_start_o),
      .mz_eng_iter_done_o      (mz_eng_iter_done_o),
      .mz_eng_busy_o           (mz_eng_busy_o)
  );

  // INPUT BUFFER
  reg decode_open = 1'b0;

  tb_eng_input_buffer #(
      .LANES (LANES),
      .HARQ_W(HARQ_W)
  ) u_ib (
      .clk      (clk),
      .open_i   (decode_open),
      .rd_en_i  (ib_rd_en),
      .rd_addr_i(ib_rd_addr),
      .rd_data_o(ib_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_open <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      decode_open <= 1'b1;
    end else if (res_valid && res_ready) begin
      decode_open <= 1'b0;
    end
  end

  // RANDOM STREAMS
  function automatic [31:0] xorshift(input [31:0] state);
    reg [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    xorshift = x;
  endfunction

  reg [31:0] bp_state = 32'h2545_F491;
  integer    hb_stall_pct = 0;
  integer    res_stall_pct = 0;
  reg [31:0] so_state = 32'h6A09_E667;
  integer    so_stall_pct = 0;

  always @(negedge clk) begin
    bp_state = xorshift(bp_state);
    hb_ready = (bp_state % 100) >= hb_stall_pct;
    bp_state = xorshift(bp_state);
    res_ready = (bp_state % 100) >= res_stall_pct;
    so_state = xorshift(so_state);
    so_ready = (so_state % 100) >= so_stall_pct;
  end

  // MONITORS
  reg     hb_bits   [0:MAX_KP+HB_W-1];
  integer n_beats = 0;
  integer n_starts = 0;
  integer n_dones = 0;
  longint start_cycle[0:FIGURES-1];
  longint done_cycle[0:FIGURES-1];
  reg     accept_seen = 1'b0;
  longint accept_cycle = 0;
  reg     res_seen = 1'b0;
  longint res_cycle = 0;
  reg     got_pass;
  reg     got_crc_ok;
  reg     got_syn_zero;
  reg     got_fallback;
  reg     got_aborted;
  integer got_iter;
  integer got_ed_iter;
  integer got_crc;
  integer got_app_writes;
  integer got_decided_sum;
  reg     [7:0] soft_got[0:MAX_BITS-1];
  integer       soft_taken[0:MAX_BITS-1];
  integer       n_chunks = 0;
  integer       chunk_errors = 0;
  integer       soft_next_k = 0;
  longint       soft_first_cycle = 0;
  longint       soft_last_cycle = 0;
  reg           soft_last_seen = 1'b0;
  string        chunk_note = "";

  always @(posedge clk) begin : monitor
    integer b;
    if (rst_n) begin
      if (so_valid && so_ready) begin
        if (n_chunks == 0) soft_first_cycle = cycle;
        soft_last_cycle = cycle;
        if (so_k != soft_next_k || so_count == 0 || so_count > 64 || soft_last_seen) begin
          if (chunk_errors == 0) begin
            chunk_note = $sformatf("chunk %0d at k %0d count %0d, expected k %0d%s", n_chunks, so_k, so_count,
                                   soft_next_k, soft_last_seen ? " after the last chunk" : "");
          end
          chunk_errors = chunk_errors + 1;
        end
        for (b = 0; b < 64; b = b + 1) begin
          if (b < so_count && so_k + b < MAX_BITS) begin
            soft_got[so_k+b] = so_data[b*8+:8];
            soft_taken[so_k+b] = soft_taken[so_k+b] + 1;
          end else if (b >= so_count && so_data[b*8+:8] != 8'd0) begin
            if (chunk_errors == 0) chunk_note = $sformatf("chunk %0d has byte %0d set beyond its count", n_chunks, b);
            chunk_errors = chunk_errors + 1;
          end
        end
        soft_next_k = so_k + so_count;
        soft_last_seen = so_last;
        n_chunks = n_chunks + 1;
      end
      if (cmd_valid && cmd_ready) begin
        accept_seen = 1'b1;
        accept_cycle = cycle;
      end
      if (hb_valid && hb_ready) begin
        for (b = 0; b < HB_W; b = b + 1) begin
          if (n_beats * HB_W + b < MAX_KP + HB_W) hb_bits[n_beats*HB_W+b] = hb_data[b];
        end
        n_beats = n_beats + 1;
      end
      if (iter_start) begin
        if (n_starts < FIGURES) start_cycle[n_starts] = cycle;
        n_starts = n_starts + 1;
      end
      if (iter_done) begin
        if (n_dones < FIGURES) done_cycle[n_dones] = cycle;
        n_dones = n_dones + 1;
      end
      if (res_valid && res_ready) begin
        res_seen = 1'b1;
        res_cycle = cycle;
        got_pass = res_pass;
        got_crc_ok = res_crc_ok;
        got_syn_zero = res_syn_zero;
        got_fallback = res_fallback;
        got_aborted = res_aborted;
        got_iter = res_iter;
        got_ed_iter = res_ed_iter;
        got_crc = res_crc;
        got_app_writes = res_app_writes;
        got_decided_sum = res_decided_sum;
      end
    end
  end

  // CASE STATE
  string  run_dir;
  string  name;
  integer bg;
  integer zc;
  integer kp;
  integer crc_sel;
  integer max_iter;
  integer term;
  integer ed_en;
  integer ed_limit;
  integer t0;
  integer td;
  string  expect_list;
  integer soft_case;
  integer ncb;
  integer so_bp;
  integer soft_saturated;
  integer offset;
  integer cover_cols;
  integer app_per_iter;
  integer hb_bp;
  integer res_bp;
  integer action;
  integer gap;
  integer conv;
  integer has_bits;
  integer seed;
  integer known;
  integer cols;
  integer passes;
  integer n_bits;
  integer case_errors;
  integer total_errors = 0;
  integer cases_run = 0;
  integer cases_failed = 0;
  integer known_failed = 0;
  integer monitor_errors = 0;
  string  failed_names = "";
  string  known_names = "";
  reg     [31:0] case_rng;
  integer        events_fallback;
  integer        events_limit;
  integer        events_crc;
  longint        abort_cycle;

  reg     [7:0] llr_file[0:MAX_BITS-1];
  integer       llr[0:MAX_BITS-1];
  reg           sent_bits[0:MAX_KP-1];

  // expected values from the model
  integer exp_pass;
  integer exp_crc_ok;
  integer exp_syn_zero;
  integer exp_fallback;
  integer exp_iter;
  integer exp_ed_iter;
  integer exp_crc;
  integer exp_app_writes;
  integer exp_decided_sum;
  integer exp_layers;
  integer exp_overturned;
  integer exp_pass_reenables;
  integer exp_ed_end;
  integer exp_carried;
  integer exp_figures;
  integer exp_limit_end;
  integer exp_crc_end;
  reg     exp_hard[0:MAX_KP-1];
  integer fig_start[0:FIGURES-1];
  integer fig_last[0:FIGURES-1];

  // Bit-serial CRC from a zero register over hard bits 0 to K' - 1
  function automatic integer crc_of_beats(input integer select, input integer count);
    reg     [23:0] poly;
    reg     [23:0] state;
    integer        width;
    integer        n;
    reg            feedback;
    poly  = (select == 0) ? 24'h864CFB : (select == 1) ? 24'h800063 : 24'h001021;
    width = (select == 2) ? 16 : 24;
    state = 24'd0;
    for (n = 0; n < count; n = n + 1) begin
      feedback = state[width-1] ^ hb_bits[n];
      state = (state << 1) ^ (feedback ? poly : 24'd0);
      if (width == 16) state[23:16] = 8'd0;
    end
    crc_of_beats = state;
  endfunction

  function automatic integer ceil_div(input integer a, input integer b);
    ceil_div = (a + b - 1) / b;
  endfunction

  task automatic case_error(input string what);
    case_errors = case_errors + 1;
    $error("%s: %s", name, what);
  endtask

  task automatic check_field(input string field, input integer got, input integer expected);
    if (got !== expected) case_error($sformatf("%s is %0d, model %0d", field, got, expected));
  endtask

  // MODEL RUN
  task automatic model_decode(input integer cap);
    integer n;
    integer status;
    status = mz_dpi_dec_reset();
    status = mz_dpi_dec_cfg(bg - 1, zc, kp, crc_sel, cap, term, ed_en, ed_limit, t0, td, offset, cover_cols, HARQ_W,
                            LANES);
    if (status != 0) case_error($sformatf("model refused the configuration (%0d)", status));
    for (n = 0; n < n_bits; n = n + 1) begin
      status = mz_dpi_dec_set_llr(n, llr[n]);
      if (status != 0) begin
        case_error($sformatf("model refused LLR %0d = %0d (%0d)", n, llr[n], status));
        n = n_bits;
      end
    end
    status = mz_dpi_dec_run();
    if (status != 0) case_error($sformatf("model run failed (%0d)", status));
    exp_pass = mz_dpi_dec_result(0);
    exp_crc_ok = mz_dpi_dec_result(1);
    exp_syn_zero = mz_dpi_dec_result(2);
    exp_fallback = mz_dpi_dec_result(3);
    exp_iter = mz_dpi_dec_result(4);
    exp_ed_iter = mz_dpi_dec_result(5);
    exp_crc = mz_dpi_dec_result(6);
    exp_app_writes = mz_dpi_dec_result(7);
    exp_decided_sum = mz_dpi_dec_result(8);
    exp_figures = mz_dpi_dec_result(9);
    exp_layers = mz_dpi_dec_result(10);
    exp_pass_reenables = mz_dpi_dec_result(11);
    exp_overturned = mz_dpi_dec_result(12);
    exp_ed_end = mz_dpi_dec_result(13);
    exp_carried = mz_dpi_dec_result(14);
  endtask

  task automatic model_expect;
    integer n;
    integer i;
    integer limit;
    integer full_cap;
    integer passed_at;
    integer case_term;
    full_cap = max_iter;
    case_term = term;

    // Block passing in its last iteration: cap one below the iteration that passes with termination
    if (conv) term = 1;
    model_decode(max_iter);
    term = case_term;
    if (conv) begin
      passed_at = exp_iter;
      if (exp_pass != 1 || passed_at < 2) begin
        case_error($sformatf("scenario not reached: with cap %0d the model gives pass %0d after %0d iterations",
                             full_cap, exp_pass, passed_at));
      end else begin
        max_iter = passed_at - 1;
        model_decode(max_iter);
        $display("[engine] %s: passes in iteration %0d with termination, cap set to %0d", name, passed_at, max_iter);
        if (exp_pass != 1 || exp_syn_zero != 1 || exp_iter != max_iter) begin
          case_error($sformatf("model: block that passes iteration %0d with termination gives pass %0d syn_zero %0d iterations %0d at cap %0d",
                               passed_at, exp_pass, exp_syn_zero, exp_iter, max_iter));
        end
      end
    end

    for (n = 0; n < kp; n = n + 1) exp_hard[n] = mz_dpi_dec_hard(n);
    limit = (exp_figures < FIGURES) ? exp_figures : FIGURES;
    for (i = 0; i < limit; i = i + 1) begin
      fig_start[i] = mz_dpi_dec_iter_start(i);
      fig_last[i]  = mz_dpi_dec_iter_last_write(i);
    end
    // Decided bits are not written, so early decision can only lower the count
    if (ed_en ? (exp_app_writes > exp_iter * app_per_iter) : (exp_app_writes != exp_iter * app_per_iter)) begin
      case_error($sformatf("model counts %0d APP writes, Zc times the decoded row degrees gives %0d", exp_app_writes,
                           exp_iter * app_per_iter));
    end
    if (!ed_en && (exp_decided_sum != 0 || exp_ed_iter != 0 || exp_fallback != 0)) begin
      case_error("model reports early-decision counts with early decision off");
    end
    if (exp_figures != exp_iter) begin
      case_error($sformatf("model gives %0d iteration figures for %0d iterations", exp_figures, exp_iter));
    end

    // How the model's early-decision pass ended: by a passing iteration with a CRC mismatch, or by the
    // limit without a pass, each with a fallback or at the cap
    exp_limit_end = 0;
    exp_crc_end = 0;
    if (ed_en && exp_ed_iter > 0 && (exp_fallback || exp_iter == exp_ed_iter)) begin
      if (mz_dpi_dec_iter_passed(exp_ed_iter - 1)) exp_crc_end = exp_fallback || !exp_crc_ok;
      else exp_limit_end = exp_fallback || exp_ed_iter == ed_limit;
    end

    // A passing model decode must return the sent bits
    if (has_bits && exp_pass == 1) begin
      for (n = 0; n < kp; n = n + 1) begin
        if (exp_hard[n] !== sent_bits[n]) begin
          case_error($sformatf("model passes with bit %0d = %0d, sent %0d", n, exp_hard[n], sent_bits[n]));
          n = kp;
        end
      end
    end
  endtask

  // STIMULUS
  task automatic load_case;
    integer n;
    string  path;
    cols = (bg == 1) ? 68 : 52;
    n_bits = cols * zc;
    passes = (zc > 2 * LANES) ? 4 : (zc > LANES) ? 2 : 1;
    path = {run_dir, "/", name, ".llr"};
    for (n = 0; n < n_bits; n = n + 1) llr_file[n] = 8'hxx;
    $readmemh(path, llr_file, 0, n_bits - 1);
    for (n = 0; n < n_bits; n = n + 1) begin
      if ($isunknown(llr_file[n])) begin
        case_error($sformatf("%s: LLR %0d missing", path, n));
        n = n_bits;
      end else begin
        llr[n] = $signed(llr_file[n]);
        if (llr[n] > LLR_MAX || llr[n] < -LLR_MAX) begin
          case_error($sformatf("%s: LLR %0d = %0d beyond HARQ_W", path, n, llr[n]));
        end
      end
    end
    if (has_bits) $readmemb({run_dir, "/", name, ".bits"}, sent_bits, 0, kp - 1);
  endtask

  task automatic fill_buffer;
    reg     [WORD_W-1:0] word;
    integer w;
    integer col;
    integer p;
    integer lane;
    u_ib.seed(seed);
    for (w = 0; w < 68 * passes; w = w + 1) begin
      col = w / passes;
      p = w % passes;
      u_ib.noise_word(word);
      if (col < cols) begin
        for (lane = 0; lane < zc / passes; lane = lane + 1) begin
          word[lane*HARQ_W+:HARQ_W] = llr[col*zc+lane*passes+p];
        end
      end
      u_ib.write_word(w, word);
    end
  endtask

  // Early-decision events of the control unit's checker, taken before a case and compared after it
  task automatic snapshot_events;
    events_fallback = u_dut.u_dct.u_dct_checker.ed_fallback_events;
    events_limit = u_dut.u_dct.u_dct_checker.ed_limit_events;
    events_crc = u_dut.u_dct.u_dct_checker.ed_crc_fallback_events;
  endtask

  task automatic present_command;
    cmd_bg = (bg == 2);
    cmd_zc = zc;
    cmd_kp = kp;
    cmd_crc_sel = crc_sel;
    cmd_max_iter = max_iter;
    cmd_term_en = term;
    cmd_offset = offset;
    cmd_cover_cols = cover_cols;
    cmd_ed_en = ed_en;
    cmd_ed_limit = ed_limit;
    cmd_t0 = t0;
    cmd_td = td;
    hb_stall_pct = hb_bp;
    res_stall_pct = res_bp;
    bp_state = seed ^ 32'hA5A5_0F0F;
    cmd_soft_en = soft_case[0];
    cmd_ncb = ncb;
    so_stall_pct = so_bp;
    so_state = seed ^ 32'h3C6E_F372;
    n_chunks = 0;
    chunk_errors = 0;
    soft_next_k = 0;
    soft_last_seen = 1'b0;
    for (int n = 0; n < MAX_BITS; n++) soft_taken[n] = 0;
    n_beats = 0;
    n_starts = 0;
    n_dones = 0;
    accept_seen = 1'b0;
    res_seen = 1'b0;
    cmd_valid = 1'b1;
  endtask

  // RESULT CHECK
  task automatic check_result;
    integer n;
    integer i;
    integer limit;
    integer mismatches;
    integer first_bad;
    integer measured;
    integer modelled;
    integer base;
    if (aborting(action)) begin
      check_field("aborted", got_aborted, 1);
      check_field("hard-bit beats after an abort", n_beats, 0);
      check_field("soft-output chunks after an abort", n_chunks, 0);

      // The abort takes effect at the next layer boundary, after the APP load at the latest
      if (res_cycle - abort_cycle > ABORT_LIMIT + 68 * passes) begin
        case_error($sformatf("result %0d cycles after the abort", res_cycle - abort_cycle));
      end
      return;
    end

    check_field("aborted", got_aborted, 0);
    check_field("pass", got_pass, exp_pass);
    check_field("crc_ok", got_crc_ok, exp_crc_ok);
    check_field("syn_zero", got_syn_zero, exp_syn_zero);
    check_field("fallback", got_fallback, exp_fallback);
    check_field("iterations", got_iter, exp_iter);
    check_field("ed_iterations", got_ed_iter, exp_ed_iter);
    check_field("crc remainder", got_crc, exp_crc);
    check_field("app_writes", got_app_writes, exp_app_writes);
    check_field("decided_sum", got_decided_sum, exp_decided_sum);
    check_field("hard-bit beats", n_beats, ceil_div(kp, HB_W));

    // hard bits
    mismatches = 0;
    first_bad = -1;
    for (n = 0; n < kp && n < n_beats * HB_W; n = n + 1) begin
      if (hb_bits[n] !== exp_hard[n]) begin
        if (first_bad < 0) first_bad = n;
        mismatches = mismatches + 1;
      end
    end
    if (mismatches) begin
      case_error($sformatf("%0d hard bits differ from the model, first at bit %0d (engine %0d, model %0d)",
                           mismatches, first_bad, hb_bits[first_bad], exp_hard[first_bad]));
    end

    check_soft;

    // CRC recomputed over the streamed bits
    if (n_beats * HB_W >= kp) check_field("crc remainder of the streamed bits", got_crc, crc_of_beats(crc_sel, kp));

    // early-decision pass ends
    check_field("fallback events", u_dut.u_dct.u_dct_checker.ed_fallback_events - events_fallback, exp_fallback);
    check_field("pass ends by the limit", u_dut.u_dct.u_dct_checker.ed_limit_events - events_limit, exp_limit_end);
    check_field("pass ends by a CRC mismatch", u_dut.u_dct.u_dct_checker.ed_crc_fallback_events - events_crc,
                exp_crc_end);

    // iteration figures
    check_field("iteration start pulses", n_starts, exp_iter);
    check_field("iteration done pulses", n_dones, exp_iter);
    limit = n_starts;
    if (n_dones < limit) limit = n_dones;
    if (exp_figures < limit) limit = exp_figures;
    if (FIGURES < limit) limit = FIGURES;
    // A fallback after a CRC mismatch reloads, so its iterations are timed from its own first start
    for (i = 0; i < limit; i = i + 1) begin
      base = (exp_fallback && exp_ed_end == 1 && i >= exp_ed_iter) ? exp_ed_iter : 0;
      if (start_cycle[i] - start_cycle[base] != fig_start[i]) begin
        case_error($sformatf("iteration %0d starts at S%0d + %0d, model S%0d + %0d", i, base,
                             start_cycle[i] - start_cycle[base], base, fig_start[i]));
      end
      if (done_cycle[i] - start_cycle[base] != fig_last[i]) begin
        case_error($sformatf("iteration %0d last write at S%0d + %0d, model S%0d + %0d", i, base,
                             done_cycle[i] - start_cycle[base], base, fig_last[i]));
      end
    end

    // BG1 throughput figure against the iteration budget, and with early decision on
    if (bg == 1 && zc == 384 && exp_layers == 46 && term == 0 && n_starts >= 3 && exp_figures >= 3 &&
        (!exp_fallback || exp_ed_iter >= 3)) begin
      measured = start_cycle[2] - start_cycle[1];
      modelled = fig_start[2] - fig_start[1];
      $display("[engine] iteration figure BG1 Zc=384 46 layers LANES=%0d%s: engine %0d cycles, model %0d, budget %0d (%s)",
               LANES, ed_en ? " early decision" : "", measured, modelled, ITER_BUDGET,
               measured <= ITER_BUDGET ? "met" : "missed");
    end
  endtask

  // SOFT READOUT CHECK
  // Every position below NCB comes once, in k order, with the model's value. With ready high and one
  // word a column the readout takes one cycle a chunk, and a column of Zc positions takes ceil(Zc / 64).
  task automatic check_soft;
    integer k;
    integer expected;
    integer mismatches;
    integer first_bad;
    integer missing;
    integer chunks;
    integer column;
    integer length;
    integer span;
    integer bound;
    soft_saturated = 0;
    if (!soft_case) begin
      check_field("soft-output chunks without soft_en", n_chunks, 0);
      return;
    end
    if (chunk_errors) case_error($sformatf("%0d chunk errors, first: %s", chunk_errors, chunk_note));
    if (!soft_last_seen) case_error("no last chunk");
    check_field("end of the soft readout", soft_next_k, ncb);
    if (res_cycle <= soft_last_cycle) case_error("result before the last soft-output chunk");
    mismatches = 0;
    missing = 0;
    first_bad = -1;
    bound = (1 << (LLR_W - 1)) - 1;
    for (k = 0; k < ncb; k = k + 1) begin
      expected = mz_dpi_dec_soft(k, LLR_W);
      if (expected < 0) begin
        case_error($sformatf("model refused the soft value of k %0d (%0d)", k, expected));
        k = ncb;
      end else if (soft_taken[k] != 1) begin
        missing = missing + 1;
      end else if (soft_got[k] != expected[7:0]) begin
        if (first_bad < 0) first_bad = k;
        mismatches = mismatches + 1;
      end else if ($signed(soft_got[k]) == bound || $signed(soft_got[k]) == -bound) begin
        soft_saturated = soft_saturated + 1;
      end
    end
    if (missing) case_error($sformatf("%0d positions not sent exactly once", missing));
    if (mismatches) begin
      case_error($sformatf("%0d soft values differ from the model, first at k %0d (engine %0d, model %0d)",
                           mismatches, first_bad, $signed(soft_got[first_bad]),
                           $signed(8'(mz_dpi_dec_soft(first_bad, LLR_W)))));
    end

    chunks = 0;
    for (column = 0; column * zc < ncb; column = column + 1) begin
      length = (ncb - column * zc < zc) ? ncb - column * zc : zc;
      chunks = chunks + ceil_div(length, 64);
    end
    check_field("soft-output chunks", n_chunks, chunks);
    span = soft_last_cycle - soft_first_cycle + 1;
    $display("[engine] %s soft readout BG%0d Zc=%0d NCB=%0d LANES=%0d LLR_W=%0d: %0d chunks in %0d cycles, %0d values at +-%0d",
             name, bg, zc, ncb, LANES, LLR_W, n_chunks, span, soft_saturated, bound);
    if (so_bp == 0 && passes == 1 && span != chunks) begin
      case_error($sformatf("soft readout took %0d cycles for %0d chunks with ready high", span, chunks));
    end
  endtask

  // EXPECTED EVENTS
  // Checker event counts at the command, taken again at the end of the case
  integer events_at_start[0:4];

  function automatic integer checker_events(input integer kind);
    case (kind)
      0: checker_events = u_dut.u_dct.u_dct_checker.ed_decide_events;
      1: checker_events = u_dut.u_dct.u_dct_checker.ed_reenable_events;
      2: checker_events = u_dut.u_dct.u_dct_checker.ed_fallback_events;
      3: checker_events = u_dut.u_dct.u_dct_checker.ed_limit_events;
      default: checker_events = u_dut.u_dct.u_dct_checker.ed_crc_fallback_events;
    endcase
  endfunction

  task automatic mark_events;
    integer kind;
    for (kind = 0; kind < 5; kind = kind + 1) events_at_start[kind] = checker_events(kind);
  endtask

  // The amount behind one expect word: a checker event count, a result field or a model figure
  function automatic integer expect_amount(input string word, output bit known_word);
    known_word = 1'b1;
    case (word)
      "decide": expect_amount = checker_events(0) - events_at_start[0];
      "reenable": expect_amount = checker_events(1) - events_at_start[1];
      "fallback": expect_amount = checker_events(2) - events_at_start[2];
      "limit": expect_amount = checker_events(3) - events_at_start[3];
      "crcfallback": expect_amount = checker_events(4) - events_at_start[4];
      "edpass": expect_amount = got_ed_iter;
      "fbflag": expect_amount = got_fallback;
      "decided": expect_amount = got_decided_sum;
      "overturned": expect_amount = exp_overturned;
      "passreenable": expect_amount = exp_pass_reenables;
      "limitend": expect_amount = (exp_ed_end == 2);
      "crcend": expect_amount = (exp_ed_end == 1);
      "carried": expect_amount = exp_carried;
      "fbpassed": expect_amount = (!aborting(action) && got_fallback && got_pass);
      "capfail": expect_amount = (got_iter == max_iter && !got_pass);
      "softsat": expect_amount = soft_saturated;
      default: begin
        expect_amount = 0;
        known_word = 1'b0;
      end
    endcase
  endfunction

  // Every word of the list must be nonzero, or zero with a leading !
  task automatic check_expect;
    string  word;
    string  shown;
    integer amount;
    integer position;
    integer finish;
    bit     negate;
    bit     known_word;
    if (expect_list == "none") return;
    shown = "";
    position = 0;
    while (position <= expect_list.len()) begin
      finish = position;
      while (finish < expect_list.len() && expect_list[finish] != ",") finish = finish + 1;
      word = (finish > position) ? expect_list.substr(position, finish - 1) : "";
      position = finish + 1;
      negate = word.len() > 0 && word[0] == "!";
      if (negate) word = word.substr(1, word.len() - 1);
      amount = expect_amount(word, known_word);
      if (!known_word) case_error($sformatf("unknown expect word '%s'", word));
      else if (negate && amount != 0) case_error($sformatf("expected no %s, counted %0d", word, amount));
      else if (!negate && amount == 0) case_error($sformatf("expected %s, counted none", word));
      shown = $sformatf("%s %s%s=%0d", shown, negate ? "!" : "", word, amount);
    end
    $display("[engine] %s expect:%s", name, shown);
  endtask

  // Checker and input-buffer errors count against the case that is running
  task automatic close_case;
    integer seen;
    seen = u_dut.u_checker.fail_count + mz_check_pkg::failures + u_ib.fail_count;
    case_errors = case_errors + seen - monitor_errors;
    monitor_errors = seen;
    cases_run = cases_run + 1;
    if (case_errors && known) begin
      known_failed = known_failed + 1;
      known_names = {known_names, " ", name};
    end else if (case_errors) begin
      cases_failed = cases_failed + 1;
      total_errors = total_errors + case_errors;
      failed_names = {failed_names, " ", name};
    end else if (known) begin
      $display("[engine] %s: listed as a known issue but passed", name);
    end
  endtask

  // WAITS
  task automatic wait_cycles(input integer count);
    repeat (count) @(negedge clk);
  endtask

  task automatic hold_reset;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    abort = 1'b0;
    wait_cycles(RESET_CYCLES);
  endtask

  // Mid-decode events are timed from the first iteration start, within the first two thirds of the decode
  task automatic wait_into_decode(input integer bound);
    integer limit;
    integer delay;
    limit = 0;
    while (n_starts == 0 && !res_seen && limit < bound) begin
      @(negedge clk);
      limit = limit + 1;
    end
    delay = 1;
    if (exp_figures > 0) begin
      case_rng = xorshift(case_rng);
      delay = 1 + case_rng % (1 + (fig_last[exp_figures-1] * 2) / 3);
    end
    wait_cycles(delay);
    if (res_seen) case_error("the decode ended before the mid-decode event");
  endtask

  function automatic bit aborting(input integer kind);
    aborting = kind == ACT_ABORT || kind == ACT_ABORT_EARLY || kind == ACT_ABORT_PASS ||
        kind == ACT_ABORT_SWITCH || kind == ACT_ABORT_FALLBACK;
  endfunction

  // Aborts timed into one phase of a decode that the model sends into a fallback: the middle of the
  // early-decision pass, the cycle after its last write, or the first fallback iteration. The phase is
  // checked from the iteration pulses when the abort is raised.
  task automatic wait_into_phase(input integer kind, input integer bound);
    integer waited;
    integer delay;
    if (!exp_fallback || exp_ed_iter < 1) begin
      case_error($sformatf("scenario not reached: the model gives fallback %0d after %0d early-decision iterations",
                           exp_fallback, exp_ed_iter));
      return;
    end
    waited = 0;
    if (kind == ACT_ABORT_PASS) begin
      while (n_starts == 0 && !res_seen && waited < bound) begin
        @(negedge clk);
        waited = waited + 1;
      end
      wait_cycles(1 + fig_last[exp_ed_iter-1] / 2);
      if (res_seen || n_starts < 1 || n_dones >= exp_ed_iter) begin
        case_error($sformatf("abort not in the early-decision pass (%0d starts, %0d iterations done)", n_starts,
                             n_dones));
      end
    end else if (kind == ACT_ABORT_SWITCH) begin
      while (n_dones < exp_ed_iter && !res_seen && waited < bound) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (res_seen || n_dones != exp_ed_iter || n_starts != exp_ed_iter) begin
        case_error($sformatf("abort not between the pass and the fallback (%0d starts, %0d iterations done)",
                             n_starts, n_dones));
      end
    end else begin
      while (n_starts <= exp_ed_iter && !res_seen && waited < bound) begin
        @(negedge clk);
        waited = waited + 1;
      end
      case_rng = xorshift(case_rng);
      delay = 1 + case_rng % 64;
      wait_cycles(delay);
      if (res_seen || n_starts <= exp_ed_iter || n_dones > exp_ed_iter) begin
        case_error($sformatf("abort not in the first fallback iteration (%0d starts, %0d iterations done)",
                             n_starts, n_dones));
      end
    end
  endtask

  function automatic integer watchdog_cycles;
    integer edges;
    edges = (bg == 1) ? 316 : 197;
    watchdog_cycles = 4000 + 8 * 68 * passes + (max_iter + 2) * (2 * edges * passes + 400) +
        40 * ceil_div(kp, HB_W) * 100 / (100 - (hb_bp > res_bp ? hb_bp : res_bp)) +
        (ed_en ? 8 * 68 * passes + (max_iter + 1) * 4 * ceil_div(kp, HB_W) : 0) +
        (soft_case ? 4 * (ceil_div(ncb, 64) + 68) * passes * 100 / (100 - so_bp) : 0);
  endfunction

  // MAIN
  initial begin : main
    integer fd;
    integer count;
    integer lanes_file;
    integer harq_file;
    integer total;
    integer index;
    integer waited;
    integer expected_accept;
    integer bound;
    integer checker_fails;
    integer ib_fails;
    reg     from_reset;
    reg     hung;
    longint release_cycle;

    if (!$value$plusargs("run=%s", run_dir)) $fatal(1, "no +run=FOLDER given");
    fd = $fopen({run_dir, "/run.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/run.txt", run_dir);
    count = $fscanf(fd, "%d %d %d", lanes_file, harq_file, total);
    if (count != 3) $fatal(1, "%s/run.txt: bad header", run_dir);
    if (lanes_file != LANES || harq_file != HARQ_W) begin
      $fatal(1, "%s is for LANES=%0d HARQ_W=%0d, the testbench has LANES=%0d HARQ_W=%0d", run_dir, lanes_file,
             harq_file, LANES, HARQ_W);
    end

    hold_reset;
    from_reset = 1'b1;
    release_cycle = 0;

    for (index = 0; index < total; index = index + 1) begin
      count = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d", name, bg, zc,
                      kp, crc_sel, max_iter, term, offset, cover_cols, app_per_iter, hb_bp, res_bp, action, gap, conv,
                      has_bits, known, seed, ed_en, ed_limit, t0, td, expect_list, soft_case, ncb, so_bp);
      if (count != 26) $fatal(1, "%s/run.txt: bad line %0d", run_dir, index + 2);
      case_errors = 0;
      case_rng = seed;
      hung = 1'b0;

      load_case;
      model_expect;
      fill_buffer;
      snapshot_events;

      // command in the first cycle after reset, or after the gap behind the last result
      mark_events;
      if (from_reset) begin
        present_command;
        rst_n = 1'b1;
        release_cycle = cycle;
        expected_accept = release_cycle;
      end else begin
        wait_cycles(gap);
        expected_accept = cycle;
        present_command;
      end

      waited = 0;
      while (!accept_seen && waited < ACCEPT_LIMIT) begin
        @(negedge clk);
        waited = waited + 1;
      end
      cmd_valid = 1'b0;
      if (!accept_seen) begin
        case_error("command not accepted");
        hung = 1'b1;
      end else if (accept_cycle != expected_accept) begin
        case_error($sformatf("command accepted %0d cycles late", accept_cycle - expected_accept));
      end

      // mid-decode events
      bound = watchdog_cycles();
      if (!hung && action == ACT_ABORT_EARLY) begin
        abort = 1'b1;
        abort_cycle = cycle;
      end
      if (!hung && action == ACT_ABORT) begin
        wait_into_decode(bound);
        abort = 1'b1;
        abort_cycle = cycle;
      end
      if (!hung && (action == ACT_ABORT_PASS || action == ACT_ABORT_SWITCH || action == ACT_ABORT_FALLBACK)) begin
        wait_into_phase(action, bound);
        abort = 1'b1;
        abort_cycle = cycle;
      end
      if (!hung && (action == ACT_RESET || action == ACT_RESET_LOAD || action == ACT_RESET_STREAM)) begin
        if (action == ACT_RESET) wait_into_decode(bound);
        if (action == ACT_RESET_LOAD) wait_cycles(2);
        if (action == ACT_RESET_STREAM) begin
          waited = 0;
          while (n_beats == 0 && !res_seen && waited < bound) begin
            @(negedge clk);
            waited = waited + 1;
          end
          if (n_beats == 0) case_error("no hard-bit beat before the reset");
        end
        $display("[engine] %s: reset at cycle %0d after %0d iteration starts and %0d beats", name, cycle, n_starts,
                 n_beats);
        hold_reset;
        from_reset = 1'b1;
        close_case;
        continue;
      end

      // result with watchdog
      waited = 0;
      while (!hung && !res_seen) begin
        @(negedge clk);
        waited = waited + 1;
        if (waited > bound) begin
          case_error($sformatf("watchdog: no result %0d cycles after the command (beats %0d, iterations %0d)", bound,
                               n_beats, n_starts));
          hung = 1'b1;
        end
      end
      abort = 1'b0;

      if (hung) begin
        hold_reset;
        from_reset = 1'b1;
      end else begin
        check_result;
        check_expect;
        from_reset = 1'b0;
      end

      close_case;
      if (aborting(action)) begin
        $display("[engine] %s BG%0d Zc=%0d K'=%0d cap=%0d | aborted %0d after %0d iteration starts | result %0d cycles after the abort | %s",
                 name, bg, zc, kp, max_iter, got_aborted, n_starts, res_cycle - abort_cycle,
                 case_errors ? (known ? "KNOWN ISSUE" : "FAIL") : "ok");
      end else if (ed_en) begin
        $display("[engine] %s BG%0d Zc=%0d K'=%0d L=%0d cap=%0d term=%0d off=%0d ed limit=%0d t0=%0d td=%0d | iter %0d ed %0d fallback %0d decided %0d writes %0d pass %0d syn %0d crc_ok %0d | %0d cycles | %s",
                 name, bg, zc, kp, exp_layers, max_iter, term, offset, ed_limit, t0, td, got_iter, got_ed_iter,
                 got_fallback, got_decided_sum, got_app_writes, got_pass, got_syn_zero, got_crc_ok,
                 res_cycle - accept_cycle, case_errors ? (known ? "KNOWN ISSUE" : "FAIL") : "ok");
      end else $display(
          "[engine] %s BG%0d Zc=%0d K'=%0d L=%0d cap=%0d term=%0d off=%0d | iter %0d pass %0d syn %0d crc_ok %0d | %0d cycles | %s",
          name, bg, zc, kp, exp_layers, max_iter, term, offset, got_iter, got_pass, got_syn_zero, got_crc_ok,
          res_cycle - accept_cycle, case_errors ? (known ? "KNOWN ISSUE" : "FAIL") : "ok");
    end
    $fclose(fd);

    wait_cycles(8);
    checker_fails = u_dut.u_checker.fail_count + mz_check_pkg::failures;
    ib_fails = u_ib.fail_count;
    total_errors = total_errors + checker_fails + ib_fails - monitor_errors;
    $display("[engine] early-decision events: %0d bits decided, %0d re-enabled, %0d fallbacks, %0d passes ended by the limit, %0d by a CRC mismatch",
             u_dut.u_dct.u_dct_checker.ed_decide_events, u_dut.u_dct.u_dct_checker.ed_reenable_events,
             u_dut.u_dct.u_dct_checker.ed_fallback_events, u_dut.u_dct.u_dct_checker.ed_limit_events,
             u_dut.u_dct.u_dct_checker.ed_crc_fallback_events);
    $display("[engine] %s LANES=%0d HARQ_W=%0d: %0d decodes, %0d errors outside known issues (%0d checker, %0d input buffer in all)",
             run_dir, LANES, HARQ_W, cases_run, total_errors, checker_fails, ib_fails);
    if (cases_failed) $display("[engine] failing cases:%s", failed_names);
    if (known_failed) $display("[engine] known issues still failing:%s", known_names);
    $display("%0d passed, %0d failed", cases_run - cases_failed - known_failed, cases_failed);
    if (total_errors == 0 && cases_failed == 0 && cases_run == total) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL");
    end
  end

endmodule
