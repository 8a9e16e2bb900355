// Every request kind in a set whose every way is a wildcard
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int HANG_LIMIT = 3000;
  localparam line_t BASE = 42'h5_3100;
  localparam line_t OTHER_SET = 42'h5_3180;

  int ways;
  int set;

  function automatic line_t line_of(int index);
    return same_set_line(BASE, index);
  endfunction

  // A request that never completes ends the run here, once the watchdog
  // has reported it.
  task automatic wait_done(string what, int cache, line_t line);
    int waited;
    waited = 0;
    while ((caches[cache].line_busy(line) || caches[cache].atomics.num() > 0) && waited < HANG_LIMIT + 500) begin
      @(tick);
      waited++;
    end
    if (caches[cache].line_busy(line) || caches[cache].atomics.num() > 0) begin
      tb_error($sformatf("%s: cache %0d's request on line %h not complete after %0d cycles", what, cache, line, waited));
      dump_state();
      $display("TEST FAILED: stopped at a request that did not complete");
      $finish;
    end
  endtask

  function automatic int stash_snoops();
    int count;
    count = 0;
    foreach (snoop_log[i]) begin
      if (snoop_log[i].opcode == `GHA_SNP_STASH_UNIQUE || snoop_log[i].opcode == `GHA_SNP_STASH_SHARED) count++;
    end
    return count;
  endfunction

  function automatic void check_memory(string what, line_t line);
    if (mem_read_line(line) !== image_get(line)) begin
      tb_error($sformatf("%s: memory of line %h\n  expected %h\n  seen     %h", what, line, image_get(line),
                         mem_read_line(line)));
    end
  endfunction

  `include "gha_tb_wildcard_set.svh"

  task automatic run();
    line_t upgrade_line;
    line_t write_back_line;
    line_t evict_line_of_set;
    line_t line;
    logic [31:0] value;
    atomic_value_t operand;
    done_record_t done;
    ways = (cfg.n_req > 4) ? 16 : 8;
    set = set_of(BASE);
    quiet_mesh(4);
    cfg.watchdog = HANG_LIMIT;
    wait_ready();

    // lines held before the set turns: S for an Upgrade, M for a WriteBack, E for an Evict
    upgrade_line = line_of(1);
    write_back_line = line_of(2);
    evict_line_of_set = line_of(3);
    read_line(0, upgrade_line);
    read_line(3, upgrade_line);
    expect_state(3, upgrade_line, `GHA_ST_S);
    write_line(1, write_back_line);
    read_line(2, evict_line_of_set);
    expect_state(2, evict_line_of_set, `GHA_ST_E);

    wildcard_every_way();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    clear_logs();

    // ReadShared served from memory as a miss
    line = line_of(40);
    do_load(0, line);
    wait_done("ReadShared", 0, line);
    check_broadcast("ReadShared", line);
    expect_equal("ReadShared: memory reads", reads_of(line), 1);
    done = last_done(0, line);
    expect_equal("ReadShared: CompData", done.had_data, 1);
    expect_equal("ReadShared: err", done.err, `GHA_ERR_OK);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("logged class", value[3:0], ERRC_SF_UNCORRECTABLE);
    gha_tb.u_apb.read(REG_ERR_SET, value);
    expect_equal("logged set", value[11:0], set);

    // ReadUnique, then a store into the E copy
    line = line_of(41);
    clear_logs();
    do_store(1, line);
    wait_done("ReadUnique", 1, line);
    check_broadcast("ReadUnique", line);
    expect_state(1, line, `GHA_ST_M);

    // The broadcast takes the Upgrade's S copy and the O copy's data, so the
    // Upgrade is served as a ReadUnique with data.
    clear_logs();
    do_store(3, upgrade_line);
    wait_done("Upgrade", 3, upgrade_line);
    check_broadcast("Upgrade", upgrade_line);
    expect_equal("Upgrade: with data", last_done(3, upgrade_line).had_data, 1);
    expect_state(3, upgrade_line, `GHA_ST_M);
    expect_state(0, upgrade_line, `GHA_ST_I);

    // the WriteBack buffer answers the broadcast, and the home then has no owner
    clear_logs();
    do_evict(1, write_back_line);
    wait_done("WriteBack", 1, write_back_line);
    check_broadcast("WriteBack", write_back_line);
    expect_equal("WriteBack: CompStale", last_done(1, write_back_line).stale, 1);
    expect_equal("WriteBack: memory writes", writes_of(write_back_line), 1);
    check_memory("WriteBack", write_back_line);

    clear_logs();
    do_evict(2, evict_line_of_set);
    wait_done("Evict", 2, evict_line_of_set);
    check_broadcast("Evict", evict_line_of_set);
    expect_equal("Evict: memory writes", writes_of(evict_line_of_set), 0);

    // WriteUniques with and without a dropped stash
    for (int kind = 0; kind < 4; kind++) begin
      string what;
      bit full;
      bit stash;
      full = (kind % 2 == 0);
      stash = (kind >= 2);
      what = $sformatf("%s%s", full ? "WriteUniqueFull" : "WriteUniquePtl", stash ? " with a stash" : "");
      line = line_of(42 + kind);
      clear_logs();
      while (!caches[2].write_unique(line, full, stash, 4'd0)) wait_cycles(1);
      wait_done(what, 2, line);
      check_broadcast(what, line);
      expect_equal({what, ": err"}, last_done(2, line).err, `GHA_ERR_OK);
      expect_equal({what, ": memory writes"}, writes_of(line), 1);
      check_memory(what, line);
      expect_equal({what, ": stash snoops"}, stash_snoops(), 0);
      expect_state(0, line, `GHA_ST_I);
    end

    // WriteUniques of a line that another cache holds dirty. The broadcast
    // writes the dirty line, and the miss writes R's bytes over it.
    for (int kind = 0; kind < 2; kind++) begin
      string what;
      line_data_t dirty;
      line_data_t written;
      logic [63:0] strobe;
      what = (kind == 0) ? "WriteUniqueFull of a dirty line" : "WriteUniquePtl of a dirty line";
      line = line_of(50 + kind);
      write_line(3, line);
      dirty = image_get(line);
      clear_logs();
      while (!caches[2].write_unique(line, kind == 0)) wait_cycles(1);
      written = caches[2].pending[line].write_data;
      strobe = caches[2].pending[line].write_strobe;
      wait_done(what, 2, line);
      check_broadcast(what, line);
      expect_state(3, line, `GHA_ST_I);
      expect_equal({what, ": err"}, last_done(2, line).err, `GHA_ERR_OK);
      expect_equal({what, ": memory writes"}, writes_of(line), 2);
      if (mem_read_line(line) !== merge_bytes(dirty, written, strobe)) begin
        tb_error($sformatf("%s: memory of line %h\n  expected %h\n  seen     %h", what, line,
                           merge_bytes(dirty, written, strobe), mem_read_line(line)));
      end
    end

    // CleanShared of a dirty line, CleanInvalid of an E line
    line = line_of(41);
    clear_logs();
    do_clean(3, line, 0);
    wait_done("CleanShared", 3, line);
    check_broadcast("CleanShared", line);
    expect_state(1, line, `GHA_ST_I);
    expect_equal("CleanShared: memory writes", writes_of(line), 1);
    check_memory("CleanShared", line);
    line = line_of(40);
    clear_logs();
    do_clean(3, line, 1);
    wait_done("CleanInvalid", 3, line);
    check_broadcast("CleanInvalid", line);
    expect_state(0, line, `GHA_ST_I);

    // StashOnces answered by Comp alone
    line = line_of(46);
    clear_logs();
    while (!caches[0].stash_once(line, 0, 4'd1)) wait_cycles(1);
    wait_done("StashOnceShared", 0, line);
    line = line_of(47);
    while (!caches[0].stash_once(line, 1, 4'd1)) wait_cycles(1);
    wait_done("StashOnceUnique", 0, line);
    expect_equal("stash snoops of the StashOnces", stash_snoops(), 0);
    expect_state(1, line_of(46), `GHA_ST_I);
    expect_state(1, line_of(47), `GHA_ST_I);

    // atomics, one on a line a cache holds dirty
    write_line(3, line_of(48));
    operand = {$urandom, $urandom};
    clear_logs();
    do_atomic(1, `GHA_REQ_ATOMIC_LOAD, line_of(48), 6'h8, `GHA_ATOP_ADD, `GHA_ATSIZE_8, operand);
    wait_done("AtomicLoad", 1, line_of(48));
    check_broadcast("AtomicLoad", line_of(48));
    expect_equal("AtomicLoad: err", last_atomic(1, line_of(48)).err, `GHA_ERR_OK);
    do_atomic(2, `GHA_REQ_ATOMIC_STORE, line_of(49), 6'h20, `GHA_ATOP_EOR, `GHA_ATSIZE_4, $urandom);
    wait_done("AtomicStore", 2, line_of(49));
    do_atomic(0, `GHA_REQ_ATOMIC_SWAP, line_of(49), 6'h24, 0, `GHA_ATSIZE_4, $urandom);
    wait_done("AtomicSwap", 0, line_of(49));
    do_atomic(3, `GHA_REQ_ATOMIC_COMPARE, line_of(48), 6'h0, 0, `GHA_ATSIZE_16, '0, {$urandom, $urandom});
    wait_done("AtomicCompare", 3, line_of(48));

    // a line of another set is served as usual
    clear_logs();
    write_line(0, OTHER_SET);
    expect_equal("other set: snoops", snoops_seen(OTHER_SET), 0);

    // later accesses see the last write of every line
    for (int i = 40; i < 52; i++) begin
      do_load(cfg.n_req - 1, line_of(i));
      wait_done("read back", cfg.n_req - 1, line_of(i));
      evict_line(cfg.n_req - 1, line_of(i));
    end
    read_line(2, upgrade_line);
    read_line(2, write_back_line);
    read_line(0, evict_line_of_set);
    finish_test();
  endtask
endmodule
