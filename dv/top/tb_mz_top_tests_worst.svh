// Top-level throughput tests on code blocks that do not decode

// Both phases of perf_throughput on the blocks of top_tput_nack, which fail in every transmission, with
// the memory always ready at 150-cycle latency. Each block must end at the cap without a zero syndrome,
// which shows that its last iteration did not pass and the decision swept the syndrome. With soft output
// both jobs go to queue 2, because a queue-0 block's soft writes are urgent at the DMA, and the rate is
// lowest without them. QUEUE=Q puts every job on queue Q.
task automatic test_perf_throughput_worst(bit soft_output = 0);
  string prefix = soft_output ? "worst case with soft output" : "worst case";
  int jobs_count = 2;
  int queue = soft_output ? 2 : -1;
  int blocks = 0;
  int swept = 0;
  ddr.fixed_latency = 1;
  source.gap_pct = 0;
  source.packet_gap_max = 0;
  void'($value$plusargs("JOBS=%d", jobs_count));
  void'($value$plusargs("QUEUE=%d", queue));
  if (queue < 0) begin
    setup_queue(0);
    setup_queue(1);
  end else setup_queue(queue);
  perf_throughput_phase({prefix, ", rv 0"}, 0, jobs_count, soft_output, "top_tput_nack", queue);
  perf_throughput_phase({prefix, ", rv 2 onto rv 0"}, 1, jobs_count, soft_output, "top_tput_nack", queue);

  // Every block failed at the cap and took the syndrome sweep
  foreach (host.jobs[j]) begin
    mz_job job = host.jobs[j];
    for (int r = 0; r < job.exp_num_cbs; r++) begin
      logic [127:0] status = ed_status_seen(job, r);
      blocks++;
      if (job.done && !status[MZ_S_PASS] && !status[MZ_S_SYN_ZERO] &&
          status[MZ_S_ITER+:8] == job.field(MZ_D_MAX_ITER, 8))
        swept++;
      else note($sformatf("%s CB %0d is no worst case: %s", job.describe(), r, ed_status_text(status)));
    end
  end
  $display("PERF throughput %s: %0d of %0d code blocks ended at the cap without a zero syndrome", prefix, swept,
           blocks);
  check(blocks == 8 * jobs_count && swept == blocks, $sformatf(
        "throughput %s: %0d of %0d code blocks took the syndrome sweep, %0d expected", prefix, swept, blocks,
        8 * jobs_count));
endtask

task automatic run_test_worst(string name, output bit found);
  found = 1;
  case (name)
    "perf_throughput_worst": test_perf_throughput_worst();
    "perf_throughput_worst_soft": test_perf_throughput_worst(1);
    default: found = 0;
  endcase
endtask
