// Top-level tests of write errors, the CBG context at large C and soft output under write stalls

`ifndef MZ_LOOPBACK

// HELPERS

// A decode job of the transport block of an encode job, with the encode model's output bits
// through a noiseless (snr_centi_db < 0) or an AWGN channel. The encode job is not run.
function automatic mz_job errs_decode_of(mz_job enc, int snr_centi_db, string name);
  mz_job job = new();
  int qm = int'(enc.field(MZ_D_QM, 4));
  int offset = 0;
  host.predict_encode(enc);
  job.name = name;
  job.index = ++job_counter;
  job.desc = enc.desc;
  job.set_field(MZ_D_OP, 2, 0);
  job.set_field(MZ_D_NEW_DATA, 1, 1);
  job.set_field(MZ_D_HARQ_EN, 1, 0);
  job.set_field(MZ_D_HARQ_KEEP, 1, 0);
  job.set_field(MZ_D_TERM_EN, 1, 1);
  job.set_field(MZ_D_ED_EN, 1, 0);
  job.set_field(MZ_D_MAX_ITER, 8, 8);
  job.set_field(MZ_D_ED_LIMIT, 8, 0);
  job.set_field(MZ_D_OFFSET, 3, 1);
  job.set_field(MZ_D_T0, 10, 0);
  job.set_field(MZ_D_TD, 8, 0);
  job.set_field(MZ_D_COVER_COLS, 7, enc.exp_cover_cols);
  void'(mz_dpi_chan_reset());
  for (int j = 0; j < enc.exp_g; j++) void'(mz_dpi_chan_push((enc.exp_out[j/8] >> (j % 8)) & 1));
  // The channel maps one or two bits to a symbol, and the LLRs of higher orders are taken alike
  if (mz_dpi_chan_run(qm == 1 ? 1 : 2, snr_centi_db, 24, $urandom()) != 0)
    $fatal(1, "channel refused %s", name);
  for (int r = 0; r < enc.cprime(); r++) begin
    int e = enc.e_of(enc.block_of_packet(r));
    job.add_packet(e);
    for (int i = 0; i < e; i++) job.llr.push_back(8'(mz_dpi_chan_llr(offset + i)));
    offset += e;
  end
  return job;
endfunction

// Every block of a job without CBG_EN gets E bits
function automatic void errs_set_e(mz_job job, int e);
  job.set_field(MZ_D_EA_COUNT, 8, job.cbs());
  job.set_field(MZ_D_EA, 16, e);
  job.set_field(MZ_D_EB, 16, e);
endfunction

// SPLIT WRITE ERRORS
// The AW log of one queue's ID: bursts of the encode job that end on a 4 KB boundary inside its
// output, and the bursts of the decode job issued between such a burst and the encode job's next
int split_first_bursts;
int split_interleaved;
int split_decode_bursts;
bit split_watching;

function automatic bit errs_in(longint unsigned addr, longint unsigned lo, longint unsigned bytes);
  return addr >= lo && addr < lo + bytes;
endfunction

task automatic split_watch(int q, mz_job decode, mz_job encode);
  longint unsigned out_end = encode.out_addr() + (encode.exp_g + 7) / 8;
  split_first_bursts = 0;
  split_interleaved = 0;
  split_decode_bursts = 0;
  split_watching = 1;
  fork
    begin
      bit open = 0;
      int between = 0;
      while (split_watching) begin
        @(posedge clk);
        if (rst_n !== 1'b1 || axi.awvalid !== 1'b1 || axi.awready !== 1'b1 || axi.awid != 4'(q)) continue;
        if (errs_in(axi.awaddr, encode.out_addr(), out_end - encode.out_addr())) begin
          longint unsigned burst_end = axi.awaddr + 64 * (axi.awlen + 1);
          if (open && between > 0) begin
            split_interleaved++;
            note($sformatf("%0d bursts of %s between the two bursts of %s at %h", between,
                           decode.name, encode.name, axi.awaddr));
          end
          open = burst_end[11:0] == 0 && burst_end < out_end;
          if (open) split_first_bursts++;
          between = 0;
        end else if (errs_in(axi.awaddr, decode.out_addr(), decode.tbs() / 8) ||
                     errs_in(axi.awaddr, decode.cbs_addr(), 16 * decode.cbs()) ||
                     errs_in(axi.awaddr, host.cq_base[q], 64 * host.cq_size[q])) begin
          // The encode job's record follows its last output burst, so a record here is the decode job's
          if (open) begin
            between++;
            split_decode_bursts++;
          end
        end
      end
    end
  join_none
endtask

// AWREADY is held low for 600 cycles at a time and then raised for 20, so that requests of the
// packer and the rate matcher wait together and the DMA's turn goes between them
task automatic split_gate();
  while (split_watching) begin
    ddr.aw_ready_pct = 0;
    wait_cycles(600);
    ddr.aw_ready_pct = 100;
    wait_cycles(20);
  end
  ddr.aw_ready_pct = 80;
endtask

// Job A decodes on queue q with every write answered OKAY, and job B, posted right behind it,
// encodes blocks of 64 beats that each start one beat past a 4 KB boundary, so every block's
// write request goes out as 63 beats and 1 beat. Every burst into B's output is answered DECERR.
// A's hard-bit, status and record writes share B's ID and must not take B's error.
task automatic test_wr_err_split();
  int q = $urandom_range(7, 1);
  mz_job source_a;
  mz_job a;
  mz_job b;
  longint unsigned page;
  bit [31:0] data;
  ddr.wr_lat_min = 1;
  ddr.wr_lat_max = 4;
  ddr.b_valid_pct = 100;
  ddr.wr_error_resp = 2'b11;
  dl_start();
  setup_queue(q);

  source_a = cbg_small_job("A source", 2, 16, 8, 16, 2, 0);
  errs_set_e(source_a, 480);
  a = errs_decode_of(source_a, -1, "A");
  a.set_field(MZ_D_TERM_EN, 1, 0);
  a.set_field(MZ_D_MAX_ITER, 8, 2);
  place(a, q);

  b = cbg_small_job("B", 2, 128, 3, 16, 8, 0);
  errs_set_e(b, 32768);
  place_encode(b, q);
  page = alloc(4096 * (b.cbs() + 2)) >> 12 << 12;
  b.set_field(MZ_D_OUT_ADDR, 64, page + 4096 + 64);
  b.data_wr_err = 1;
  ddr.inject(b.out_addr(), 4096 * b.cbs(), 1, -1, "B output");

  host.predict_encode(b);
  split_watch(q, a, b);
  fork
    split_gate();
  join_none
  run_job(a);
  host.submit(b);
  wait_done(a);
  wait_done(b);
  split_watching = 0;

  $display("WR ERR SPLIT: queue %0d, %0d requests of B split at 4 KB, %0d with bursts of A between their bursts, %0d bursts of A there",
           q, split_first_bursts, split_interleaved, split_decode_bursts);
  check(split_first_bursts == b.cbs(), $sformatf("%0d of the %0d blocks of B went out as two bursts",
                                                 split_first_bursts, b.cbs()));
  check(split_interleaved > 0, "no burst of A went out between the two bursts of a request of B");
  check(a.done && a.seen_cpl[MZ_C_STATUS+:8] == a.exp_status && !a.seen_cpl[MZ_C_DATA_WR_ERR] &&
        a.exp_status != MZ_ST_WRITE_ERR, $sformatf("A: status %0d and DATA_WR_ERR %0b, expected %0d and 0",
        a.seen_cpl[MZ_C_STATUS+:8], a.seen_cpl[MZ_C_DATA_WR_ERR], a.exp_status));
  check(b.done && b.seen_cpl[MZ_C_STATUS+:8] == MZ_ST_WRITE_ERR && b.seen_cpl[MZ_C_DATA_WR_ERR],
        $sformatf("B: status %0d and DATA_WR_ERR %0b, expected 4 and 1", b.seen_cpl[MZ_C_STATUS+:8],
                  b.seen_cpl[MZ_C_DATA_WR_ERR]));
  check(ddr.injection_hits("B output") >= 2 * b.cbs(), $sformatf("%0d bursts of B answered DECERR",
                                                             ddr.injection_hits("B output")));
  host.read32(MZ_R_ERR, data);
  check(data[10], $sformatf("ERR %h after a failed output write", data));
  host.read32(MZ_R_CNT_AXI_ERR, data);
  check(data == ddr.wr_error_bursts, $sformatf("CNT_AXI_ERR %0d after %0d failed write bursts", data,
                                               ddr.wr_error_bursts));
  ddr.wr_error_resp = 2'b10;
  dl_finish();
endtask

// CBG CONTEXT AT C = 253
// BG1, Zc 3, C 253 of KP 64 (TBS 10,096) in eight groups, group 0 (blocks 0 to 31) carried with
// E 32 and two iterations. The context lies at CBS_ADDR + 64 ceil(253/4) = CBS_ADDR + 4,096.
function automatic mz_job c253_job(mz_job enc, int cbgti, string name);
  mz_job job;
  enc.set_field(MZ_D_CBG_EN, 1, 1);
  enc.set_field(MZ_D_CBG_MAX, 4, 8);
  enc.set_field(MZ_D_CBGTI, 8, cbgti);
  enc.set_field(MZ_D_EA_COUNT, 8, enc.cprime());
  enc.set_field(MZ_D_EA, 16, 32);
  enc.set_field(MZ_D_EB, 16, 32);
  job = errs_decode_of(enc, 0, name);
  job.set_field(MZ_D_TERM_EN, 1, 0);
  job.set_field(MZ_D_MAX_ITER, 8, 2);
  return job;
endfunction

// A context of this transport block with random terms and counts, for the first job to read
function automatic void c253_context(mz_job job);
  bit [511:0] context_beat = '0;
  context_beat[7:0] = 8'(job.cbs());
  context_beat[11:8] = 4'(job.groups());
  context_beat[55:32] = 24'(job.tbs());
  for (int m = 0; m < job.groups(); m++) begin
    context_beat[64+32*m+:24] = 24'($urandom());
    context_beat[64+32*m+24+:8] = 8'($urandom_range(32, 0));
  end
  for (int i = 0; i < 64; i++) ddr.write_byte(job.ctx_addr() + i, context_beat[8*i+:8]);
endfunction

task automatic test_cbg_c253();
  int q = 2;
  mz_job enc;
  mz_job first;
  mz_job retx;
  byte status_bytes[$];
  setup_queue(q);
  enc = cbg_small_job("c253 source", 1, 3, 253, 5, 2, 0);
  first = c253_job(enc, 8'h01, "c253 group 0");
  place(first, q);
  check(first.ctx_addr() == first.cbs_addr() + 4096 && first.tbs() == 10096 &&
        first.cprime() == 32 && first.block_of_packet(31) == 31, $sformatf(
        "c253: context at CBS_ADDR + %0d, TBS %0d, %0d blocks carried", first.ctx_addr() -
        first.cbs_addr(), first.tbs(), first.cprime()));
  c253_context(first);
  cbg_run(first);
  check(!first.exp_cpl[MZ_C_CBG_CTX_ERR] && first.exp_ctx_read && first.exp_ctx_written,
        "c253: the model neither read nor wrote the first job's context");

  // Group 1 reads back the context of group 0
  retx = c253_job(enc, 8'h02, "c253 group 1");
  cbg_follow(retx, first, q);
  cbg_run(retx);
  check(!retx.exp_cpl[MZ_C_CBG_CTX_ERR] && retx.exp_ctx_read, "c253: the model did not use the context read back");
  check(!retx.seen_cpl[MZ_C_CBG_CTX_ERR], "c253: the retransmission did not use the context written before it");

  // The first blocks' records are compared once more after both context writes
  status_bytes = first.exp_cbs[0:63];
  host.compare_bytes("c253 CB status of blocks 0 to 3", first.cbs_addr(), status_bytes, "CB status");
  note($sformatf("c253: context at %h, CBG_ACK %h then %h", first.ctx_addr(),
                 first.seen_cpl[MZ_C_CBG_ACK+:8], retx.seen_cpl[MZ_C_CBG_ACK+:8]));
endtask

// SOFT OUTPUT UNDER WRITE STALLS
// Soft-output writes finish while the engine's hard bits still wait behind another engine's
// block at the packer. The probe counts done pulses of SOR for an engine whose hard bits are
// still offered, and the cycles in which hard bits wait before their first beat is taken.
int soft_done_early;
int soft_hard_waits;
bit soft_watching;

task automatic soft_stall_watch();
  bit begun[4] = '{0, 0, 0, 0};
  soft_done_early = 0;
  soft_hard_waits = 0;
  soft_watching = 1;
`ifndef MZ_GLS
  fork
    while (soft_watching) begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        bit offered = u_dut.u_opk.mz_opk_hb_valid_i[e] === 1'b1;
        bit taken = offered && u_dut.u_opk.mz_opk_hb_ready_o[e] === 1'b1;
        if (offered && !begun[e] && !taken) soft_hard_waits++;
        if (u_dut.u_opk.mz_opk_sor_done_i[e] === 1'b1 && offered) begin
          soft_done_early++;
          note($sformatf("soft output done on engine %0d with its hard bits offered, %0s", e,
                         begun[e] ? "partly taken" : "none taken"));
        end
        if (taken) begun[e] = u_dut.u_opk.mz_opk_hb_last_i[e] !== 1'b1;
      end
    end
  join_none
`endif
endtask

// Stretches of 30 to 430 cycles with AWREADY or WREADY low, each channel on its own
task automatic soft_stall_channel(bit address);
  while (soft_watching) begin
    int stretch = $urandom_range(430, 30);
    if (address) ddr.aw_ready_pct = 0;
    else ddr.w_ready_pct = 0;
    wait_cycles(stretch);
    if (address) ddr.aw_ready_pct = 80;
    else ddr.w_ready_pct = 85;
    wait_cycles($urandom_range(120, 10));
  end
endtask

// A soft decode job of C blocks of small payload on BG1 or BG2 at Zc 8, 15 or 30
function automatic mz_job soft_stall_job(int n);
  int zcs[3] = '{8, 15, 30};
  int qms[3] = '{1, 2, 8};
  int bg = $urandom_range(2, 1);
  int zc = zcs[$urandom_range(2, 0)];
  int qm = qms[$urandom_range(2, 0)];
  int c = $urandom_range(3, 1);
  int k = (bg == 1 ? 22 : 10) * zc;
  int most = (k - (c > 1 ? 24 : 0)) / 8;
  int payload = $urandom_range(most, c > 1 ? 2 : 3);
  int e = qm * ($urandom_range(1100, 200) / qm);
  mz_job enc = cbg_small_job($sformatf("soft stall %0d source", n), bg, zc, c, payload, qm,
                             $urandom_range(3, 0));
  mz_job job;
  errs_set_e(enc, e);
  job = errs_decode_of(enc, 300, $sformatf("soft stall %0d", n));
  if (n % 2 == 1) begin
    job.set_field(MZ_D_ED_EN, 1, 1);
    job.set_field(MZ_D_ED_LIMIT, 8, 3);
    job.set_field(MZ_D_T0, 10, 60);
    job.set_field(MZ_D_TD, 8, 8);
  end
  return job;
endfunction

task automatic test_soft_stall();
  int jobs = 10;
  setup_queue(1);
  setup_queue(2);
  soft_stall_watch();
  fork
    soft_stall_channel(1);
    soft_stall_channel(0);
  join_none
  for (int n = 0; n < jobs; n++) begin
    mz_job job = soft_stall_job(n);
    place(job, 1 + n % 2);
    soften(job);
    run_job(job);
  end
  wait_all();
  soft_watching = 0;
  ddr.aw_ready_pct = 80;
  ddr.w_ready_pct = 85;
  $display("SOFT STALL: %0d cycles of hard bits offered and not begun, %0d soft-output done pulses ahead of their hard bits",
           soft_hard_waits, soft_done_early);
  check(host.soft_blocks_compared > 0, "no soft output compared");
`ifndef MZ_GLS
  check(soft_done_early > 0, "no soft output ended while its engine's hard bits waited");
`endif
endtask

`endif

task automatic run_test_errs(string name, output bit found);
  found = 1;
  case (name)
`ifndef MZ_LOOPBACK
    "wr_err_split": test_wr_err_split();
    "cbg_c253": test_cbg_c253();
    "soft_stall": test_soft_stall();
`endif
    default: found = 0;
  endcase
endtask
