// Stash latency targets: request to stash snoop (6 cycles, also into a full
// set whose victim is recalled) and the target's answer or the line's last
// beat to the CompData (4 cycles with no recall, reported with one)
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int TARGET = 1;

  longint worst_snoop;
  longint worst_snoop_full;
  longint worst_data;
  longint worst_data_recall;

  // the later of the pull and the line's last beat: WrData of a full write, R of a StashOnce
  function automatic longint line_ready(port_stash_t st, logic [`GHA_HTID_W-1:0] htid, line_t line);
    longint last;
    last = st.answered;
    foreach (mesh.home_in_log[i]) begin
      if (mesh.home_in_log[i].flit.cls == CLS_DAT && mesh.home_in_log[i].flit.htid == htid
          && mesh.home_in_log[i].when > last) last = mesh.home_in_log[i].when;
    end
    foreach (r_last_log[i]) if (r_last_log[i].line == line && r_last_log[i].id == htid && r_last_log[i].when > last) last = r_last_log[i].when;
    return last;
  endfunction

  task automatic measure(string what, int requester, line_t line, int kind, bit recall);
    port_stash_t st;
    int index;
    longint snoop_latency;
    longint data_latency;
    caches[TARGET].pull_pct = 100;
    wait_memory_quiet(20);
    wait_cycles(20);
    clear_logs();
    mesh.clear_port_logs();
    r_last_log.delete();
    send_stash(requester, line, kind, TARGET);
    wait_stash_done(line);
    if (!last_stash(line, st) || !st.pulled) begin
      tb_error($sformatf("%s: no pulled stash of line %h", what, line));
      return;
    end
    index = stash_snoop_index(line);
    snoop_latency = st.snooped - st.arrival;
    data_latency = st.data_first - line_ready(st, snoop_log[index].htid, line);
    note($sformatf("%s: stash snoop %0d cycles after the request, CompData %0d cycles after the pull and the line", what,
                   snoop_latency, data_latency));
    if (recall) begin
      if (snoop_latency > worst_snoop_full) worst_snoop_full = snoop_latency;
      if (data_latency > worst_data_recall) worst_data_recall = data_latency;
      // the stash snoop goes ahead of the recall's
      foreach (snoop_log[i]) begin
        if (snoop_log[i].line != line && snoop_log[i].when < st.snooped) begin
          tb_error($sformatf("%s: recall snoop of line %h in cycle %0d, ahead of the stash snoop in cycle %0d", what,
                             snoop_log[i].line, snoop_log[i].when, st.snooped));
        end
      end
    end else begin
      if (snoop_latency > worst_snoop) worst_snoop = snoop_latency;
      if (data_latency > worst_data) worst_data = data_latency;
    end
  endtask

  task automatic run();
    int ways;
    line_t base;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    worst_snoop = 0;
    worst_snoop_full = 0;
    worst_data = 0;
    worst_data_recall = 0;
    ways = (cfg.n_req > 4) ? 16 : 8;

    // lines that no cache holds
    for (int i = 0; i < 8; i++) begin
      measure($sformatf("WriteUniqueFull %0d", i), 0, 42'h6_1000 + i * 16, STASH_WRITE_FULL, 0);
      measure($sformatf("StashOnceShared %0d", i), 2, 42'h6_2000 + i * 16, STASH_ONCE_SHARED, 0);
    end

    // a full set of idle lines: every stash recalls a victim
    cfg.capacity = 4 * ways;
    for (int k = 0; k < 2; k++) begin
      base = 42'h6_4000 + k * 64;
      for (int i = 0; i < ways; i++) read_line(3, same_set_line(base, i));
      wait_memory_quiet(20);
      measure($sformatf("WriteUniqueFull into full set %0d", k), 0, same_set_line(base, ways), STASH_WRITE_FULL, 1);
      measure($sformatf("StashOnceShared into full set %0d", k), 2, same_set_line(base, ways + 1), STASH_ONCE_SHARED, 1);
    end

    figure("stash_snoop_latency", real'(worst_snoop), "cycles", worst_snoop <= 6);
    figure("stash_snoop_latency_full_set", real'(worst_snoop_full), "cycles", worst_snoop_full <= 6);
    figure("stash_compdata_latency", real'(worst_data), "cycles", worst_data <= 4);
    figure_info("stash_compdata_latency_with_recall", real'(worst_data_recall), "cycles");
    stash_counters_check("latency", 0, 20);
    finish_test();
  endtask
endmodule
