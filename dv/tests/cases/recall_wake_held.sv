// Exit walk recalls meet the free wakes of held WriteUniques, so a recall wake is held behind a free wake
`include "gha_defs.vh"

// Every walk recall is woken through the link step, and the wake queue
// takes one wake a cycle, a free's first. The leaving requester holds
// lines in the first sets of the walk, and reads wait behind
// WriteUniqueFull requests whose B is held. As soon as the walk's first
// recall wake shows, the Bs are let go, so the frees of the writes wake
// the reads while the walk recalls the next lines. A recall wake that
// meets a free wake is held in the tracker and pushed in a later cycle
// without one, and the close pick stops while it is held.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LINES = 8;
  localparam int CHAINS = 8;

  int leaving;

  // probes of the tracker chain
  typedef struct {
    longint when;
    int trk;
  } wake_record_t;
  wake_record_t holds[$];
  wake_record_t pushes[$];
  int held_not_kept;
  int held_push_on_free;
  int close_while_held;
  int recall_wakes;

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n) begin
      if (gha_tb.u_dut.u_trk.u_chain.link_wake_reg) recall_wakes++;
      if (gha_tb.u_dut.u_trk.u_chain.link_new_hold) begin
        holds.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.link_rc_reg)});
      end
      if (gha_tb.u_dut.u_trk.u_chain.link_held_push) begin
        pushes.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.link_held_index)});
        if (gha_tb.u_dut.u_trk.u_chain.free_wake) held_push_on_free++;
      end
      if (gha_tb.u_dut.u_trk.u_chain.link_held_any && gha_tb.u_dut.u_trk.u_chain.close_pick_valid) close_while_held++;
    end
  end

  // A hold in cycle t shows as the tracker's held bit in cycle t + 1.
  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && holds.size() > 0 && holds[$].when == cycle - 1 &&
        !gha_tb.u_dut.u_trk.u_chain.link_held_reg[holds[$].trk])
      held_not_kept++;
  end

  function automatic line_t walk_line(int k);
    return line_t'(k + 1);
  endfunction

  function automatic line_t chain_line(int k);
    return 42'h6_0300 + line_t'(k);
  endfunction

  task automatic round(int delay, output int round_holds);
    int holds_before;
    int wakes_before;
    int writers[2];
    int readers[2];
    int writes;
    int waited;
    int snoops;
    writers = '{0, 2};
    readers = '{2, 3 % cfg.n_req};
    holds_before = holds.size();

    // the leaving requester holds one line in each of the first sets of the walk
    for (int k = 0; k < LINES; k++) begin
      read_line(0, walk_line(k));
      read_line(leaving, walk_line(k));
      expect_state(leaving, walk_line(k), `GHA_ST_S);
    end

    // reads linked behind full-line writes whose B is held
    clear_logs();
    mem_write_hold = 1;
    for (int k = 0; k < CHAINS; k++) do_write_unique(writers[k%2], chain_line(k), 1);
    waited = 0;
    while (mem_writes_open.num() < CHAINS && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal("held writes", mem_writes_open.num(), CHAINS);
    for (int k = 0; k < CHAINS; k++) do_load(readers[k%2], chain_line(k));
    wait_requests_taken();
    wait_cycles(20);

    // let the writes go once the walk wakes its first recall
    wakes_before = recall_wakes;
    fork
      exit_domain(leaving, 100);
      begin
        while (recall_wakes == wakes_before) wait_cycles(1);
        wait_cycles(delay);
        writes = 0;
        foreach (mem_writes_open[id]) begin
          mem_write_allow[id] = 1;
          writes++;
        end
        expect_equal("writes let go", writes, CHAINS);
      end
    join
    mem_write_hold = 0;
    mem_write_allow.delete();
    wait_idle();
    round_holds = holds.size() - holds_before;
    note($sformatf("delay %0d: %0d recall wakes held", delay, round_holds));

    // one walk snoop a line, and every read got the written line
    for (int k = 0; k < LINES; k++) begin
      snoops = snoops_seen(walk_line(k), -1, leaving);
      expect_equal($sformatf("delay %0d: walk snoops of line %0d", delay, k), snoops, 1);
      expect_state(leaving, walk_line(k), `GHA_ST_I);
    end
    for (int k = 0; k < CHAINS; k++) begin
      expect_equal($sformatf("delay %0d: memory writes of chain line %0d", delay, k), writes_of(chain_line(k)), 1);
      if (caches[readers[k%2]].get_state(chain_line(k)) == `GHA_ST_I) begin
        tb_error($sformatf("delay %0d: read of chain line %0d holds no copy", delay, k));
      end
    end

    // leave the lines empty for the next round
    enter_domain(leaving);
    for (int k = 0; k < CHAINS; k++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (caches[r].get_state(chain_line(k)) != `GHA_ST_I) evict_line(r, chain_line(k));
      end
    end
    for (int k = 0; k < LINES; k++) begin
      if (caches[0].get_state(walk_line(k)) != `GHA_ST_I) evict_line(0, walk_line(k));
    end
    wait_idle();
  endtask

  task automatic run();
    int round_holds;
    int total;
    leaving = 1;
    quiet_mesh(4);
    cfg.capacity   = 64;
    cfg.miss_queue = 64;
    wait_ready();

    total = 0;
    for (int delay = 0; delay < 4; delay++) begin
      round(delay, round_holds);
      total += round_holds;
    end

    // Every held wake is kept a cycle and pushed later in a cycle without a free wake.
    if (total == 0) tb_error("no recall wake was held behind a free wake");
    foreach (holds[h]) begin
      int found;
      found = 0;
      foreach (pushes[p]) if (pushes[p].trk == holds[h].trk && pushes[p].when > holds[h].when) found = 1;
      if (!found) tb_error($sformatf("held recall wake of tracker %0d was never pushed", holds[h].trk));
    end
    expect_equal("held wakes pushed", pushes.size(), holds.size());
    expect_equal("held wakes not kept", held_not_kept, 0);
    expect_equal("held wakes pushed beside a free wake", held_push_on_free, 0);
    expect_equal("close picks while a wake is held", close_while_held, 0);
    note($sformatf("%0d recall wakes, %0d held", recall_wakes, total));
    finish_test();
  endtask
endmodule
