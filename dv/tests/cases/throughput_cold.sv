// Random-address read misses at one request every 2 cycles against a
// 150-cycle memory, from a cold snoop filter (R channel at least 90% busy)
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    longint start_beats;
    longint start_cycle;
    real busy;
    int next_cache;
    cfg.lat_min = 2;
    cfg.lat_max = 2;
    cfg.capacity = 1000000;
    cfg.miss_queue = 12;
    cfg.random_lines = 1;
    gha_tb.u_axi.read_latency = 150;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();
    next_cache = 0;
    for (int step = 0; step < 12000; step++) begin
      if (step == 2000) begin
        start_beats = gha_tb.u_axi.r_beats;
        start_cycle = cycle;
      end
      if (step % 2 == 0) begin
        for (int tries = 0; tries < cfg.n_req; tries++) begin
          int cache;
          cache = (next_cache + tries) % cfg.n_req;
          if (caches[cache].has_room() && caches[cache].load(caches[cache].pick_line())) begin
            next_cache = cache + 1;
            break;
          end
        end
      end
      wait_cycles(1);
    end
    busy = 100.0 * real'(gha_tb.u_axi.r_beats - start_beats) / real'(cycle - start_cycle);
    if (cfg.n_req > 4) figure("r_busy_cold", busy, "%", busy >= 90.0);
    else figure_info("r_busy_cold_small", busy, "%");
    figure_info("max_reads_in_flight", real'(gha_tb.u_axi.max_reads_in_flight), "reads");
    finish_test_no_flush();
  endtask
endmodule
