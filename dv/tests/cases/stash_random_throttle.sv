// Random traffic with stashes while the credit throttle moves from
// requester to requester, down to no credits at all, so that throttled
// requesters still answer and pull stashes
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  localparam int TRAFFIC_CYCLES = 12000;

  task automatic run();
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 30;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_stash = 15;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    cfg.snp_delay_max = 10;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    clear_logs();
    stash_counters_start();
    fork
      run_traffic(TRAFFIC_CYCLES);
      begin
        for (int round = 0; round < TRAFFIC_CYCLES / 1000 - 1; round++) begin
          int requester;
          int limit;
          requester = $urandom % cfg.n_req;
          limit = (round % 4 == 1) ? 0 : $urandom % 4;
          gha_tb.u_apb.write(REG_WI_THROTTLE, (32'(limit) << 8) | (32'(requester) << 4) | 32'h1);
          wait_cycles(1000);
        end
        gha_tb.u_apb.write(REG_WI_THROTTLE, 32'h400);
      end
    join
    stash_counters_check("stashes under the credit throttle");
    expect_stash_activity("stashes under the credit throttle", 50, 20, 10, 20);
    finish_test();
  endtask
endmodule
