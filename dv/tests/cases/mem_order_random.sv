// Random traffic with slow, scattered B responses, so that same-line
// requests often wait behind a memory write. The first phase uses a small
// pool of lines with many WriteUnique and clean requests, the second crowds
// a few snoop filter sets so that recalls write dirty victims.
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t pool[$];
    int ways;
    ways = (cfg.n_req > 4) ? 16 : 8;
    cfg.line_pool = 16;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_store = 50;
    cfg.pct_evict = 15;
    cfg.pct_io_write = 10;
    cfg.pct_clean = 10;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.write_latency = 150;
    gha_tb.u_axi.latency_jitter = 300;
    gha_tb.u_axi.read_latency = 30;
    gha_tb.u_axi.ready_stall_pct = 10;
    wait_ready();
    run_traffic(20000);

    for (int set = 0; set < 3; set++) begin
      for (int i = 0; i < ways * 2; i++) pool.push_back(same_set_line(42'h12_0000 + set * 7, i));
    end
    cfg.capacity = 24;
    for (int cycle_count = 0; cycle_count < 20000; cycle_count++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (chance(cfg.traffic_pct)) begin
          line_t line;
          line = pool[$urandom % pool.size()];
          if (chance(10)) void'(caches[r].evict(line, 0));
          else if (chance(5)) void'(caches[r].write_unique(line, chance(50)));
          else if (chance(5)) void'(caches[r].clean(line, chance(50)));
          else if (chance(50)) void'(caches[r].store(line));
          else void'(caches[r].load(line));
        end
      end
      wait_cycles(1);
    end
    wait_idle();
    note($sformatf("%0d memory accesses followed the previous one of their line within 32 cycles",
                   gha_tb.u_axi.line_follow_ups));
    if (gha_tb.u_axi.line_follow_ups == 0) tb_error("no memory access followed closely on another of its line");
    finish_test();
  endtask
endmodule
