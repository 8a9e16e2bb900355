// The exit walk reaches the last set while no tracker is free, and must wait for one
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int FULL_SETS = 4;
  localparam int SETUP_LIMIT = 5000;

  int leaving;
  int sharer;
  int trackers;
  int ways;

  // The writes of the victim recalls are held, so each recall keeps its
  // tracker, and the misses behind them keep theirs because reads are held.
  task automatic hold_recall_pool(line_t bases[FULL_SETS]);
    int waited;
    for (int k = 0; k < FULL_SETS; k++) begin
      int writer;
      writer = 2 + k % (cfg.n_req - 2);
      for (int i = 0; i < ways; i++) write_line(writer, same_set_line(bases[k], 16'h10 + i));
    end
    mem_write_hold = 1;
    mem_read_hold = 1;
    for (int k = 0; k < FULL_SETS; k++) begin
      do_load(sharer, same_set_line(bases[k], 16'h80));
      waited = 0;
      while (mem_writes_open.num() < k + 1 && waited < SETUP_LIMIT) begin
        wait_cycles(1);
        waited++;
      end
    end
    for (int id = cfg.n_req; id < first_shared_htid(); id++) begin
      if (!mem_writes_open.exists(id)) tb_error($sformatf("recall tracker %0d holds no write", id));
    end
  endtask

  // the rest of the shared pool, with held WriteUniqueFull from every requester but the leaving one
  task automatic hold_shared_pool(line_t base, bit busy_sets[int]);
    int writes;
    int source;
    int waited;
    line_t line;
    writes = trackers - first_shared_htid() - FULL_SETS;
    source = 0;
    line = base;
    for (int i = 0; i < writes; i++) begin
      while (busy_sets.exists(set_of(line))) line++;
      if (source == leaving) source = (source + 1) % cfg.n_req;
      do_write_unique(source, line, 1);
      source = (source + 1) % cfg.n_req;
      line++;
    end
    wait_requests_taken();
    waited = 0;
    while (mem_writes_open.num() < writes + FULL_SETS && waited < SETUP_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal("held writes", mem_writes_open.num(), writes + FULL_SETS);
  endtask

  task automatic run();
    line_t held;
    logic [2:0] sharer_state;
    line_t bases[FULL_SETS];
    bit busy_sets[int];
    int walk_wait;
    leaving = 1;
    sharer = 0;
    trackers = (cfg.n_req > 4) ? 128 : 32;
    ways = (cfg.n_req > 4) ? 16 : 8;
    cfg.capacity = 256;
    cfg.miss_queue = 64;
    cfg.watchdog = 100000;
    quiet_mesh(4);
    wait_ready();

    // the leaving cache holds one S line, in the set that a pass reads last
    held = same_set_line((line_t'(1) << cfg.set_w) - 1, 16'h300);
    read_line(sharer, held);
    read_line(leaving, held);
    expect_state(leaving, held, `GHA_ST_S);
    sharer_state = caches[sharer].get_state(held);

    // every recall and shared tracker busy
    busy_sets[(1 << cfg.set_w) - 1] = 1;
    for (int k = 0; k < FULL_SETS; k++) begin
      bases[k] = 42'h7_0000 + k * 64;
      if (busy_sets.exists(set_of(bases[k]))) tb_error($sformatf("set %0d is used twice", set_of(bases[k])));
      busy_sets[set_of(bases[k])] = 1;
    end
    hold_recall_pool(bases);
    hold_shared_pool(42'h9_0000, busy_sets);
    clear_logs();

    // A pass needs at most four cycles a set while other ops wait, so by
    // then the walk has read the last set and found no tracker.
    start_exit(leaving, 100);
    while (mesh.exit_on_port[leaving] < 0) wait_cycles(1);
    walk_wait = 5 << cfg.set_w;
    wait_cycles(walk_wait);
    expect_equal("dom_ack while the walk waits for a tracker", dom_ack_pins[leaving], 1);
    expect_equal("snoops to the leaving cache while no tracker is free", snoops_seen(held, -1, leaving), 0);

    mem_write_hold = 0;
    mem_read_hold = 0;
    wait_exit(leaving);
    expect_equal("walk snoops of the held line", snoops_seen(held, `GHA_SNP_CLEAN_INV, leaving, 0), 1);
    expect_equal("other snoops to the leaving cache", snoops_seen(held, -1, leaving), 1);
    expect_state(sharer, held, sharer_state);

    enter_domain(leaving);
    read_line(leaving, held);
    finish_test();
  endtask
endmodule
