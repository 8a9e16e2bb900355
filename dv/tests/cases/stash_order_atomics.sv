// A stash behind a run of atomics, and atomics behind a stash
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int TARGET = 3;

  function automatic bit atomics_arrived();
    for (int r = 0; r < 3; r++) foreach (caches[r].atomics[txn]) if (caches[r].atomics[txn].arrival < 0) return 0;
    return 1;
  endfunction

  task automatic run();
    line_t line;
    longint b_cycle;
    longint dbid;
    int waited;
    port_stash_t st;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    caches[TARGET].pull_pct = 100;
    line = 42'h6_B000;

    // a run of three AtomicLoad ADD, then a StashOnceShared and a write stash: the member holding the line writes memory
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_WRITE_FULL; kind += 2) begin
      string what;
      what = {stash_kind_name(kind), " behind a run of atomics"};
      wait_memory_quiet(20);
      clear_logs();
      gha_tb.u_axi.b_seen.delete();
      gha_tb.u_axi.write_latency = 100;
      for (int r = 0; r < 3; r++) do_atomic(r, `GHA_REQ_ATOMIC_LOAD, line, 6'h00, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'(r + 1));

      // the stash goes out once every atomic is at the home
      waited = 0;
      while (waited < 1000 && !atomics_arrived()) begin
        wait_cycles(1);
        waited++;
      end
      send_stash(kind == STASH_WRITE_FULL ? 0 : 1, line, kind, TARGET);
      b_cycle = -1;
      waited = 0;
      while (line_open(line) && waited < 20000) begin
        wait_cycles(1);
        waited++;
        if (b_cycle < 0 && gha_tb.u_axi.b_seen.exists(line)) b_cycle = cycle;
      end
      for (int r = 0; r < 3; r++) wait_atomics(r);
      wait_stash_done(line);
      gha_tb.u_axi.write_latency = 20;
      // one run, or more when a member ended its run before the next atomic came
      if (writes_of(line) - (kind == STASH_WRITE_FULL ? 1 : 0) < 1 || writes_of(line) - (kind == STASH_WRITE_FULL ? 1 : 0) > 3) begin
        tb_error($sformatf("%s: %0d memory writes", what, writes_of(line)));
      end
      if (last_stash(line, st) && (b_cycle < 0 || st.snooped <= b_cycle)) begin
        tb_error($sformatf("%s: stash snoop in cycle %0d, the run's B in cycle %0d", what, st.snooped, b_cycle));
      end
      expect_stash(what, line, TARGET, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, 1);
      evict_if_held(TARGET, line);
      line++;
    end

    // atomics behind a stash that the target pulled: DBIDResp at once, served after the stash, the target snooped as owner
    for (int kind = STASH_ONCE_UNIQUE; kind <= STASH_WRITE_FULL; kind++) begin
      string what;
      what = {"atomics behind a ", stash_kind_name(kind)};
      caches[TARGET].stash_delay = 100;
      wait_memory_quiet(20);
      clear_logs();
      mesh.clear_port_logs();
      send_stash(0, line, kind, TARGET);
      waited = 0;
      while (arrival_of(0, line) < 0 && caches[0].line_busy(line) && waited < 1000) begin
        wait_cycles(1);
        waited++;
      end
      do_atomic(1, `GHA_REQ_ATOMIC_LOAD, line, 6'h08, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h7);
      do_atomic(2, `GHA_REQ_ATOMIC_SWAP, line, 6'h10, 3'h0, `GHA_ATSIZE_4, 64'h1234);
      wait_atomics(1);
      wait_atomics(2);
      wait_stash_done(line);
      caches[TARGET].stash_delay = 0;
      expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, 1, `GHA_ST_E, 0);
      if (last_stash(line, st)) begin
        dbid = home_message_cycle(CLS_RSP, `GHA_RSP_DBID, 1);
        if (dbid < 0 || dbid >= st.answered) begin
          tb_error($sformatf("%s: DBIDResp of the atomic in cycle %0d, not before the target's answer in cycle %0d", what,
                             dbid, st.answered));
        end
      end
      expect_equal({what, ": SnpCleanInv to the target as owner"}, snoops_seen(line, `GHA_SNP_CLEAN_INV, TARGET), 1);
      expect_state(TARGET, line, `GHA_ST_I);
      expect_entry(what, line, '0, -1);
      line++;
    end

    for (int k = 0; k < 4; k++) read_line(2, 42'h6_B000 + k);
    stash_counters_check("stashes and atomics", 0, 4);
    finish_test();
  endtask
endmodule
