# Throughput on code blocks that do not decode
TOP_TESTS += perf_throughput_worst perf_throughput_worst_soft

# 1.967 Gb/s for rv 2 onto rv 0 with SOFT_EN and both jobs on queue 2, against 2 Gb/s
TOP_KNOWN_FAILS += top_perf_throughput_worst_soft
