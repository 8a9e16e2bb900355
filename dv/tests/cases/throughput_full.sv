// The same read misses with full caches, so that every miss also evicts
// a line (the steady-state figure, reported without a target)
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
    cfg.capacity = 32;
    cfg.miss_queue = 12;
    cfg.evict_buffers = 8;
    cfg.random_lines = 1;
    gha_tb.u_axi.read_latency = 150;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();
    next_cache = 0;
    for (int step = 0; step < 14000; step++) begin
      if (step == 4000) begin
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
    figure_info(cfg.n_req > 4 ? "r_busy_full_caches" : "r_busy_full_caches_small", busy, "%");
    finish_test_no_flush();
  endtask
endmodule
