// Random traffic with stashes while WI_WAY_DISABLE changes, and stashes and
// reads crowding one set, so that new entries for targets recall victims
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  localparam int TRAFFIC_CYCLES = 12000;
  localparam int RECALL_COUNTER = 11;

  // One read or stash of a line of the crowded set, from the first
  // requester with room, tried for up to 20 cycles.
  task automatic crowd_request(line_t line, bit read);
    for (int waited = 0; waited < 20; waited++) begin
      int first;
      first = $urandom % cfg.n_req;
      for (int k = 0; k < cfg.n_req; k++) begin
        int cache;
        int target;
        bit sent;
        cache = (first + k) % cfg.n_req;
        target = (cache + 1 + $urandom % (cfg.n_req - 1)) % cfg.n_req;
        if (read) begin
          sent = caches[cache].get_state(line) == `GHA_ST_I && caches[cache].can_issue(line) && caches[cache].load(line);
        end else begin
          case ($urandom % 4)
            0: sent = caches[cache].stash_once(line, 0, 4'(target));
            1: sent = caches[cache].stash_once(line, 1, 4'(target));
            2: sent = caches[cache].write_unique(line, 1, 1, 4'(target));
            default: sent = caches[cache].write_unique(line, 0, 1, 4'(target));
          endcase
        end
        if (sent) return;
      end
      wait_cycles(1);
    end
  endtask

  // Reads and stashes of the lines of one set, from random requesters to
  // random other targets. The reads go round more lines than the set has
  // ways, so the set stays full once they have all been read.
  task automatic crowd_set(line_t base, int ways);
    for (int i = 0; i < TRAFFIC_CYCLES / 10; i++) begin
      if (i % 2 == 0) crowd_request(same_set_line(base, (i / 2) % (ways + 6)), 1);
      else crowd_request(same_set_line(base, $urandom % (ways + 6)), 0);
      wait_cycles(10);
    end
  endtask

  task automatic run();
    int ways;
    longint recalls;
    ways = gha_tb.SF_WAYS;
    cfg.line_pool = 40;
    cfg.capacity = 64;
    cfg.traffic_pct = 20;
    cfg.pct_evict = 10;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_stash = 15;
    cfg.home_in_stall_pct = 10;
    cfg.snp_delay_max = 10;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(RECALL_COUNTER), EVT_RECALL);
    clear_logs();
    stash_counters_start();
    fork
      run_traffic(TRAFFIC_CYCLES);
      crowd_set(42'h5_5100, ways);

      // random masks, all ways disabled once (the mask is then ignored), and none
      begin
        for (int round = 0; round < 6; round++) begin
          logic [31:0] mask;
          mask = (round == 3) ? 32'hffff : ($urandom & ((32'h1 << ways) - 1));
          gha_tb.u_apb.write(REG_WI_WAY_DISABLE, mask);
          wait_cycles(1500);
          if (round % 2 == 1) begin
            gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);
            wait_cycles(300);
          end
        end
        gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);
      end
    join
    stash_counters_check("stashes with disabled ways");
    expect_stash_activity("stashes with disabled ways", 50, 20, 10, 20);
    read_counter(RECALL_COUNTER, recalls);
    note($sformatf("%0d recalls", recalls));
    if (recalls == 0) tb_error("the traffic recalled no victim");
    finish_test();
  endtask
endmodule
