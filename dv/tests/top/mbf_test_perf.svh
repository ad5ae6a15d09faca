// ============================================================================
// mbf_test_perf.svh : throughput, latency and image-quality measurements
// ============================================================================

task automatic run_perf_test(input string name, output bit found);
  found = 1'b0;
endtask
