// Random traffic with atomics of every kind on a small pool of lines, with backpressure on every port
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int malformed;
    cfg.line_pool = 24;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_atomic = 30;
    cfg.pct_atomic_malformed = 3;
    cfg.home_in_stall_pct = 20;
    cfg.crd_stall_pct = 20;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 20;
    gha_tb.u_axi.read_latency = 30;
    keep_done_log = 0;
    wait_ready();
    run_traffic(20000);
    finish_test();

    malformed = 0;
    foreach (atomic_log[i]) if (atomic_log[i].malformed) malformed++;
    note($sformatf("%0d atomics completed, %0d malformed", atomic_log.size(), malformed));
    if (atomic_log.size() < 500) tb_error($sformatf("only %0d atomics completed", atomic_log.size()));
    if (malformed == 0) tb_error("no malformed atomic was sent");
  endtask
endmodule
