// Read traffic against a memory that holds ARREADY, AWREADY and WREADY low
// for long stretches and interleaves R beats of different IDs
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    cfg.capacity = 16;
    cfg.traffic_pct = 30;
    cfg.pct_store = 10;
    cfg.pct_evict = 8;
    cfg.pct_io_write = 2;
    cfg.pct_clean = 2;
    gha_tb.u_axi.read_latency = 30;
    gha_tb.u_axi.latency_jitter = 30;
    gha_tb.u_axi.interleave = 1;
    gha_tb.u_axi.ar_stall_pct = 6;
    gha_tb.u_axi.aw_stall_pct = 6;
    gha_tb.u_axi.w_stall_pct = 6;
    gha_tb.u_axi.stall_run_max = 80;
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();

    // misses all over the address space
    cfg.random_lines = 1;
    traffic_on = 1;
    wait_cycles(2500);

    // AR shut for 400 cycles with reads waiting behind it
    gha_tb.u_axi.ar_stall_pct = 100;
    wait_cycles(400);
    gha_tb.u_axi.ar_stall_pct = 6;
    wait_cycles(1500);

    // a small pool, where reads meet write-backs and forwards of their lines
    cfg.random_lines = 0;
    cfg.line_pool = 48;
    wait_cycles(2500);
    traffic_on = 0;
    wait_idle();

    expect_equal("AR handshakes answered by their last R beat", gha_tb.u_axi.reads_done, ar_log.size());
    expect_equal("reads in flight at the end", gha_tb.u_axi.reads_in_flight, 0);
    if (ar_log.size() < 500) tb_error($sformatf("only %0d memory reads in the run", ar_log.size()));
    note($sformatf("%0d memory reads, at most %0d in flight", ar_log.size(), gha_tb.u_axi.max_reads_in_flight));
    finish_test();
  endtask
endmodule
