// The target's own request ahead of a stash of the line, and a request that
// the target wants to send between its pull and its CompAck
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int REQUESTER = 0;
  localparam int TARGET = 1;
  localparam int OTHER = 2;

  task automatic run();
    line_t line;
    int waited;
    int drops;
    int snoops;
    longint acked;
    port_stash_t st;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h6_D000;
    drops = 0;
    snoops = 0;

    // the target's ReadShared ahead of a StashOnce: the target ends with its bit set, so the StashOnce is dropped
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_ONCE_UNIQUE; kind++) begin
      what = {"target's ReadShared ahead of a ", stash_kind_name(kind)};
      caches[TARGET].pull_pct = 100;
      clear_logs();
      do_load(TARGET, line);
      wait_cycles(1);
      send_stash(REQUESTER, line, kind, TARGET);
      wait_line(TARGET, line);
      wait_stash_done(line);
      expect_equal({what, ": stash snoops"}, stash_snoops_in_log(), 0);
      expect_state(TARGET, line, `GHA_ST_E);
      drops++;
      line++;
    end

    // the target's ReadShared ahead of a write stash: the write snoops the target, then offers it the line
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      what = {"target's ReadShared ahead of a ", stash_kind_name(kind)};
      caches[TARGET].pull_pct = 100;
      clear_logs();
      do_load(TARGET, line);
      wait_cycles(1);
      send_stash(REQUESTER, line, kind, TARGET);
      wait_line(TARGET, line);
      wait_stash_done(line);
      expect_equal({what, ": snoops to the target"}, snoops_seen(line, -1, TARGET), 2);
      expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);
      snoops++;
      line++;
    end

    // the target wants to evict the line right after its pull: the Evict waits for its CompAck
    for (int kind = 0; kind < 4; kind++) begin
      what = {"target's request after its pull of a ", stash_kind_name(kind)};
      caches[TARGET].pull_pct = 100;
      mesh.cache_extra_lat[CLS_DAT][TARGET] = 60;
      clear_logs();
      mesh.clear_port_logs();
      send_stash(REQUESTER, line, kind, TARGET);
      waited = 0;
      while (caches[TARGET].stashes.num() == 0 && waited < 1000) begin
        wait_cycles(1);
        waited++;
      end
      // the target evicts the line as soon as it may, which is after its CompAck
      if (caches[TARGET].stashes.num() > 0) do_evict(TARGET, line);
      wait_line(TARGET, line);
      wait_stash_done(line);
      mesh.cache_extra_lat[CLS_DAT][TARGET] = 0;
      expect_stash(what, line, TARGET, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, 1,
                   `GHA_ST_E, 0);
      expect_state(TARGET, line, `GHA_ST_I);
      acked = last_stash(line, st) ? st.acked : -1;
      foreach (mesh.home_out_log[i]) begin
        // nothing for a request of the target but the stash's CompData before the CompAck
        if (mesh.home_out_log[i].flit.tgt == TARGET && mesh.home_out_log[i].flit.cls == CLS_RSP
            && mesh.home_out_log[i].when < acked) begin
          tb_error($sformatf("%s: response opcode %0d to the target in cycle %0d, before its CompAck in cycle %0d", what,
                             mesh.home_out_log[i].flit.opcode, mesh.home_out_log[i].when, acked));
        end
      end
      snoops++;
      line++;
    end

    stash_counters_check("target's requests", drops, snoops);
    finish_test();
  endtask
endmodule
