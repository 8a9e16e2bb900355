// Each target-side drop reason beside the same stash that the home offers:
// the requester itself, an offline target, and STASH_CTRL.EN, whose change
// leaves a stash already decided to run to its end
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic offered(string what, int requester, line_t line, int kind, int target);
    caches[target].pull_pct = 100;
    wait_memory_quiet(20);
    clear_logs();
    stash_request(requester, line, kind, target);
    wait_stash_done(line);
    expect_stash(what, line, target, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, 1);
    evict_if_held(target, line);
  endtask

  task automatic run();
    int offline;
    int drops;
    int snoops;
    int waited;
    line_t line;
    port_stash_t st;
    offline = cfg.n_req - 1;
    cfg.online_mask[offline] = 1'b0;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    line = 42'h7_8000;
    drops = 0;
    snoops = 0;

    for (int kind = 0; kind < 4; kind++) begin
      // the requester itself, then another target
      expect_dropped("target is the requester", 1, line, kind, 1, 2);
      drops++;
      line++;
      offered("target is another requester", 1, line, kind, 2);
      snoops++;
      line++;

      // an offline target, then an online one
      expect_dropped("target offline", 0, line, kind, offline, 2);
      drops++;
      line++;
      offered("target online", 0, line, kind, 1);
      snoops++;
      line++;
    end

    // EN written 0 while a stash waits for its target's late answer: that stash runs to its end
    for (int kind = 0; kind < 4; kind++) begin
      caches[2].pull_pct = 100;
      caches[2].stash_delay = 300;
      clear_logs();
      send_stash(0, line, kind, 2);
      waited = 0;
      while (stash_snoop_index(line) < 0 && waited < 1000) begin
        wait_cycles(1);
        waited++;
      end
      gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
      wait_stash_done(line);
      caches[2].stash_delay = 0;
      expect_stash({"EN cleared under a decided ", stash_kind_name(kind)}, line, 2,
                   kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, 1);
      evict_if_held(2, line);
      snoops++;
      line++;
      expect_dropped("EN 0", 0, line, kind, 2, 1);
      drops++;
      line++;
      gha_tb.u_apb.write(REG_STASH_CTRL, 32'h1);
      offered("EN 1 again", 0, line, kind, 2);
      snoops++;
      line++;
    end

    expect_nothing_logged("drop reasons");
    stash_counters_check("drop reasons", drops, snoops);
    finish_test();
  endtask
endmodule
