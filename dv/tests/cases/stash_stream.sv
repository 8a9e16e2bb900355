// Four writers stash fresh lines to other requesters, one WriteUniqueFull
// every 4 cycles in total, every target pulling at once: lines reach their
// targets at 90% of the offered rate or more, from a cold snoop filter and
// from a full one where every stash recalls a victim
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  localparam int WRITERS = 4;
  localparam int PERIOD = 4;
  localparam int STEPS = 12000;
  localparam int WARM_STEPS = 2000;
  // event counter 11 counts RECALL, beside the stash events on 12 to 15
  localparam int RECALL_COUNTER = 11;

  typedef struct {
    int writer;
    int target;
    line_data_t data;
  } stream_stash_t;

  stream_stash_t stashed[line_t];
  int next_target[WRITERS];
  int next_cache;

  // Each writer names the other requesters in turn.
  function automatic bit offer(int writer);
    line_t line;
    int target;
    line = fresh_random_line();
    target = (writer + 1 + next_target[writer]) % cfg.n_req;
    if (!caches[writer].write_unique(line, 1, 1, 4'(target))) begin
      fig_used_lines.delete(line);
      return 0;
    end
    next_target[writer] = (next_target[writer] + 1) % (cfg.n_req - 1);
    stashed[line] = '{writer: writer, target: target, data: caches[writer].pending[line].write_data};
    return 1;
  endfunction

  // One request every PERIOD cycles, from the writers in turn. An offer
  // the writer cannot send yet waits and goes out as soon as it can.
  task automatic stream(string name, string figure_name);
    int owed[WRITERS];
    longint fills_start;
    longint start_cycle;
    longint offered;
    real rate;
    foreach (owed[w]) owed[w] = 0;
    offered = 0;
    for (int step = 0; step < STEPS; step++) begin
      if (step == WARM_STEPS) begin
        fills_start = stash_fills;
        start_cycle = cycle;
      end
      if (step % PERIOD == 0) begin
        owed[(step / PERIOD) % WRITERS]++;
        if (step >= WARM_STEPS) offered++;
      end
      for (int w = 0; w < WRITERS; w++) if (owed[w] > 0 && offer(w)) owed[w]--;
      wait_cycles(1);
    end
    rate = 100.0 * real'(stash_fills - fills_start) / (real'(cycle - start_cycle) / real'(PERIOD));
    note($sformatf("%s: %0d lines reached their targets in %0d cycles, %0d offered, %0d offers still waiting", name,
                   stash_fills - fills_start, cycle - start_cycle, offered, owed[0] + owed[1] + owed[2] + owed[3]));
    figure(figure_name, rate, "%", rate >= 90.0);
    wait_stashes_done(100000);
  endtask

  // Every stash of the phase reached its named target once, as CompData of
  // both beats with the written data, and no target declined.
  function automatic void check_deliveries(string name);
    int beats[line_t];
    line_data_t seen[line_t];
    line_t htid_line[int];
    int stash_snoops_seen;
    int missing;
    int wrong;
    stash_snoops_seen = 0;
    foreach (fig_log[i]) begin
      if (fig_is_stash_snoop(i)) begin
        stash_snoops_seen++;
        htid_line[fig_log[i].htid] = fig_log[i].line;
        if (!stashed.exists(fig_log[i].line)) begin
          tb_error($sformatf("%s: stash snoop of line %h, which no writer stashed", name, fig_log[i].line));
        end else if (fig_log[i].node != stashed[fig_log[i].line].target) begin
          tb_error($sformatf("%s: stash snoop of line %h to requester %0d, the writer named %0d", name, fig_log[i].line,
                             fig_log[i].node, stashed[fig_log[i].line].target));
        end
      end else if (fig_log[i].kind == FIG_DAT_OUT && htid_line.exists(fig_log[i].htid)) begin
        line_t line;
        line_data_t value;
        line = htid_line[fig_log[i].htid];
        if (!stashed.exists(line) || fig_log[i].node != stashed[line].target) continue;
        value = seen.exists(line) ? seen[line] : '0;
        value[fig_log[i].beat*256+:256] = fig_log[i].data;
        seen[line] = value;
        beats[line]++;
      end
    end
    expect_equal({name, ": stash snoops against stashed lines"}, stash_snoops_seen, stashed.num());
    missing = 0;
    wrong = 0;
    foreach (stashed[line]) begin
      string what;
      what = "";
      if (!beats.exists(line)) begin
        missing++;
        if (missing <= 3) what = "never reached";
      end else if (beats[line] != 2 || seen[line] !== stashed[line].data) begin
        wrong++;
        if (wrong <= 3) what = $sformatf("reached in %0d beats with %s data", beats[line],
                                         seen[line] === stashed[line].data ? "the written" : "other");
      end
      if (what != "") begin
        note($sformatf("%s: line %h from requester %0d %s requester %0d", name, line, stashed[line].writer, what,
                       stashed[line].target));
      end
    end
    if (missing > 0 || wrong > 0) begin
      tb_error($sformatf("%s: of %0d stashed lines, %0d never reached their target and %0d did not arrive once with the written data",
                         name, stashed.num(), missing, wrong));
    end
    expect_equal({name, ": declines"}, stash_declines, 0);
  endfunction

  // a random line of the given set that no cache holds
  function automatic line_t line_in_set(int set);
    line_t line;
    do begin
      line = caches[0].pick_line();
      line = line ^ line_t'(set_of(line) ^ set);
    end while (global_state.exists(line));
    return line;
  endfunction

  function automatic bit issue_miss(line_t line);
    for (int tries = 0; tries < cfg.n_req; tries++) begin
      int cache;
      cache = (next_cache + tries) % cfg.n_req;
      if (caches[cache].has_room() && caches[cache].load(line)) begin
        next_cache = cache + 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Fill every way of every set with read misses, one set after the other
  // in each pass, so that no miss needs a victim.
  task automatic fill_filter();
    int ways;
    int sets;
    int needed[];
    int left;
    ways = gha_tb.SF_WAYS;
    sets = 1 << cfg.set_w;
    needed = new[sets];
    left = 0;
    for (int set = 0; set < sets; set++) begin
      needed[set] = ways - (set_lines.exists(set) ? set_lines[set].num() : 0);
      left += needed[set];
    end
    note($sformatf("filling the snoop filter: %0d misses", left));
    next_cache = 0;
    while (left > 0) begin
      for (int set = 0; set < sets; set++) begin
        if (needed[set] == 0) continue;
        while (!issue_miss(line_in_set(set))) wait_cycles(1);
        needed[set]--;
        left--;
        wait_cycles(2);
      end
    end
    wait_idle();
    foreach (set_lines[set]) begin
      if (set_lines[set].num() != ways) tb_error($sformatf("set %0d holds %0d lines after the fill", set, set_lines[set].num()));
    end
    expect_equal("sets holding a line after the fill", set_lines.num(), sets);
    note($sformatf("snoop filter full: %0d sets of %0d ways", sets, ways));
  endtask

  task automatic phase(string name, string figure_name);
    longint recalls;
    stashed.delete();
    fig_clear();
    clear_logs();
    gha_tb.u_apb.write(reg_evc_sel(RECALL_COUNTER), EVT_RECALL);
    stash_counters_start();
    fig_logging = 1;
    stream(name, figure_name);
    fig_logging = 0;
    check_deliveries(name);
    stash_counters_check(name, 0, stashed.num());
    read_counter(RECALL_COUNTER, recalls);
    note($sformatf("%s: %0d stashes, %0d recalls", name, stashed.num(), recalls));
    if (figure_name == "stash_stream_full") begin
      if (recalls < stashed.num()) tb_error($sformatf("%s: %0d recalls for %0d stashes into a full filter", name, recalls,
                                                      stashed.num()));
    end
  endtask

  task automatic run();
    cfg.lat_min = 2;
    cfg.lat_max = 2;
    cfg.snp_delay_min = 0;
    cfg.snp_delay_max = 0;
    cfg.stash_pull_pct = 100;
    cfg.stash_buffers = 64;
    cfg.capacity = 1000000;
    cfg.miss_queue = 32;
    cfg.random_lines = 1;
    fig_keep_data = 1;
    wait_ready();

    phase("cold filter", "stash_stream_cold");

    fill_filter();
    phase("full filter", "stash_stream_full");
    finish_test_no_flush();
  endtask
endmodule
