// Stashes whose target needs a new entry in a full set with every way reserved wait for a retry
`include "gha_defs.vh"

// The set is filled with clean lines, and slow snoop answers keep one
// victim recall a way open while the stashes are decided. Each stash then
// finds every way reserved, waits for a retry, and is offered to its
// target once a way has been written.
module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  `include "gha_tb_retry_count.svh"

  task automatic run();
    line_t base;
    line_t line;
    int ways;
    int target;
    int kind;
    logic [31:0] retries;
    quiet_mesh(4);
    cfg.capacity   = 1000;
    cfg.miss_queue = 8;
    cfg.watchdog   = 20000;
    wait_ready();
    ways = reg_ways();
    base = 42'h1C_0500;
    for (int r = 0; r < cfg.n_req; r++) caches[r].pull_pct = 100;

    // the set filled with clean lines held by every requester
    for (int i = 0; i < ways; i++) read_line(i % cfg.n_req, same_set_line(base, i));
    wait_memory_quiet(50);
    stash_counters_start();
    count_retries();
    wait_cycles(8);

    // one miss a way takes every way, then four stashes of new lines
    cfg.snp_delay_min = 200;
    cfg.snp_delay_max = 200;
    for (int i = 0; i < ways; i++) do_load(i % cfg.n_req, same_set_line(base, ways + i));
    wait_cycles(20);
    for (int s = 0; s < 4; s++) begin
      line   = same_set_line(base, 2 * ways + s);
      kind   = (s % 2 == 0) ? STASH_WRITE_FULL : STASH_ONCE_SHARED;
      target = (s + 1) % cfg.n_req;
      send_stash(s % cfg.n_req, line, kind, target);
    end
    for (int s = 0; s < 4; s++) wait_stash_done(same_set_line(base, 2 * ways + s));
    cfg.snp_delay_min = 0;
    cfg.snp_delay_max = 0;
    wait_idle();
    wait_memory_quiet(50);

    gha_tb.u_dbg.read(reg_dbg_cnt_val(0), retries);
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    note($sformatf("RETRY ops %0d", retries));
    if (retries == 0) tb_error("no stash waited for a retry, so the case was not reached");

    // every stash offered once its entry was written, and pulled
    for (int s = 0; s < 4; s++) begin
      line   = same_set_line(base, 2 * ways + s);
      kind   = (s % 2 == 0) ? STASH_WRITE_FULL : STASH_ONCE_SHARED;
      target = (s + 1) % cfg.n_req;
      expect_stash($sformatf("%s %0d", stash_kind_name(kind), s), line, target,
                   (kind == STASH_WRITE_FULL) ? `GHA_SNP_STASH_UNIQUE : `GHA_SNP_STASH_SHARED, 1);
    end
    stash_counters_check("stashes that waited for a way", 0, 4);

    // the stashed lines read back from another requester
    for (int s = 0; s < 4; s++) read_line((s + 2) % cfg.n_req, same_set_line(base, 2 * ways + s));
    finish_test();
  endtask
endmodule
