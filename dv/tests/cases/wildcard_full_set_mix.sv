// Concurrent and random requests in a set whose every way is a wildcard, beside another set
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int HANG_LIMIT = 3000;
  localparam line_t BASE = 42'h6_4200;
  localparam line_t OTHER_BASE = 42'h6_4280;
  localparam int RANDOM_CYCLES = 4000;
  localparam int POOL = 12;

  int ways;
  int set;

  function automatic line_t line_of(int index);
    return same_set_line(BASE, index);
  endfunction

  // The watchdog reports a request that never completes, and the run stops
  // here rather than pile up errors behind it.
  task automatic wait_all(string what);
    int waited;
    waited = 0;
    while (!all_idle() && waited < HANG_LIMIT + 500) begin
      @(tick);
      waited++;
    end
    if (!all_idle()) begin
      tb_error($sformatf("%s: requests not complete after %0d cycles", what, waited));
      dump_state();
      $display("TEST FAILED: stopped at requests that did not complete");
      $finish;
    end
  endtask

  function automatic int stash_snoops_in_set();
    int count;
    count = 0;
    foreach (snoop_log[i]) begin
      if (set_of(snoop_log[i].line) != set) continue;
      if (snoop_log[i].opcode == `GHA_SNP_STASH_UNIQUE || snoop_log[i].opcode == `GHA_SNP_STASH_SHARED) count++;
    end
    return count;
  endfunction

  `include "gha_tb_wildcard_set.svh"

  // one random request of a cache for a line, when the cache can take it
  function automatic void random_request(int cache, line_t line);
    logic [3:0] target;
    target = 4'($urandom % cfg.n_req);
    case ($urandom % 9)
      0, 1: void'(caches[cache].load(line));
      2, 3: void'(caches[cache].store(line));
      4: void'(caches[cache].evict(line, 1));
      5: void'(caches[cache].write_unique(line, chance(50), chance(50), target));
      6: void'(caches[cache].clean(line, chance(50)));
      7: void'(caches[cache].stash_once(line, chance(50), target));
      default: begin
        // The cache model's random atomic does not look for a pulled stash of the
        // line, so the case keeps requester rule 8 itself.
        if (!caches[cache].stash_on_line(line)) void'(caches[cache].random_atomic(line));
      end
    endcase
  endfunction

  task automatic run();
    line_t pool[$];
    line_t other[4];
    ways = (cfg.n_req > 4) ? 16 : 8;
    set = set_of(BASE);
    quiet_mesh(4);
    cfg.watchdog = HANG_LIMIT;
    cfg.capacity = 16;
    wait_ready();
    for (int i = 0; i < 4; i++) other[i] = same_set_line(OTHER_BASE, i);
    if (set_of(other[0]) == set) tb_error("the other lines share the set");

    wildcard_every_way();
    clear_logs();

    // Requests that need no entry first, then reads and a stash write that
    // would need one, then more of the set behind them and lines of another set.
    do_atomic(0, `GHA_REQ_ATOMIC_LOAD, line_of(40), 6'h10, `GHA_ATOP_ADD, `GHA_ATSIZE_8, {$urandom, $urandom});
    while (!caches[1].stash_once(line_of(41), 0, 4'd2)) wait_cycles(1);
    do_write_unique(2, line_of(42), 1);
    do_clean(3, line_of(43), 1);
    do_load(0, line_of(44));
    do_store(1, line_of(45));
    while (!caches[3].write_unique(line_of(46), 1, 1, 4'd0)) wait_cycles(1);
    do_write_unique(2, line_of(47), 1);
    do_clean(1, line_of(48), 1);
    do_load(2, line_of(44));
    do_atomic(3, `GHA_REQ_ATOMIC_SWAP, line_of(45), 6'h20, 0, `GHA_ATSIZE_4, $urandom);
    for (int i = 0; i < 4; i++) do_store(i % cfg.n_req, other[i]);
    wait_all("first batch");

    for (int i = 42; i < 49; i++) begin
      check_broadcast($sformatf("line %h", line_of(i)), line_of(i), (i == 44 || i == 45) ? 2 : 1);
    end
    expect_equal("stash snoops in the set", stash_snoops_in_set(), 0);
    for (int i = 0; i < 4; i++) expect_equal("other set: broadcasts", snoops_seen(other[i], `GHA_SNP_CLEAN_INV), 0);
    wait_memory_quiet(40);
    foreach (image[line]) begin
      if (unchecked.exists(line) || global_state.exists(line)) continue;
      if (mem_read_line(line) !== image[line]) tb_error($sformatf("memory of line %h differs from the image", line));
    end

    // random traffic over lines of the set and of the other set
    for (int i = 0; i < POOL; i++) pool.push_back(line_of(60 + i));
    for (int i = 0; i < 4; i++) pool.push_back(other[i]);
    clear_logs();
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (chance(8)) random_request(r, pool[$urandom % pool.size()]);
      end
      wait_cycles(1);
    end
    wait_all("random traffic");
    expect_equal("stash snoops in the set, random traffic", stash_snoops_in_set(), 0);

    // later reads see the last write of every line
    for (int i = 0; i < pool.size(); i++) begin
      if (caches[0].get_state(pool[i]) == `GHA_ST_I) begin
        read_line(0, pool[i]);
        evict_line(0, pool[i]);
      end
    end
    finish_test();
  endtask
endmodule
