// Stash latencies: request to stash snoop (6 cycles, also into a full set),
// pull or last beat to the target's CompData (4 cycles without a recall, and
// reported with one), and the end of a stash to the next request (16 cycles)
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  longint snoop_values[$];
  longint snoop_full_values[$];
  longint data_values[$];
  longint data_recall_values[$];
  longint next_values[$];
  longint plain_values[$];
  int snoop_missing;
  int snoop_full_missing;
  int data_missing;
  int data_recall_missing;
  int next_missing;

  function automatic int target_of(int writer, int round);
    return (writer + 1 + round % (cfg.n_req - 1)) % cfg.n_req;
  endfunction

  function automatic void clear_delays(int writer, int target);
    mesh.home_extra_lat[CLS_RSP][target] = 0;
    mesh.home_extra_lat[CLS_DAT][writer] = 0;
    gha_tb.u_axi.read_latency = 20;
  endfunction

  // Send the stash without waiting for it.
  task automatic start_stash(int writer, line_t line, int kind, int target);
    case (kind)
      STASH_ONCE_SHARED: while (!caches[writer].stash_once(line, 0, 4'(target))) wait_cycles(1);
      default: while (!caches[writer].write_unique(line, 1, 1, 4'(target))) wait_cycles(1);
    endcase
  endtask

  // Lone stashes of lines that no cache holds, of every kind. The pull
  // comes before or after the line's last beat, as the round's delays make
  // it. The snoop bound is the specification's for WriteUniqueFull and
  // StashOnceShared, and the CompData bound holds for every kind.
  task automatic lone_stashes();
    for (int round = 0; round < 24; round++) begin
      int kind;
      int writer;
      int target;
      int variant;
      line_t line;
      stash_trace_t st;
      string name;
      kind = round % 4;
      writer = round % cfg.n_req;
      target = target_of(writer, round / 4);
      variant = (round / 4) % 3;
      line = fresh_random_line();
      name = $sformatf("lone round %0d, %s from %0d to %0d", round, stash_kind_name(kind), writer, target);
      if (variant == 1) mesh.home_extra_lat[CLS_RSP][target] = 40;
      if (variant == 2) begin
        mesh.home_extra_lat[CLS_DAT][writer] = 40;
        gha_tb.u_axi.read_latency = 80;
      end
      fig_clear();
      stash_request(writer, line, kind, target);
      wait_stashes_done();
      clear_delays(writer, target);
      st = stash_trace(writer, line);
      if (!st.found) begin
        tb_error($sformatf("%s: no stash snoop", name));
        if (kind == STASH_WRITE_FULL || kind == STASH_ONCE_SHARED) snoop_missing++;
        data_missing++;
        continue;
      end
      if (kind == STASH_WRITE_FULL || kind == STASH_ONCE_SHARED) snoop_values.push_back(st.snoop - st.request);
      if (!st.pulled) begin
        tb_error($sformatf("%s: the target did not pull", name));
        data_missing++;
      end else if (st.compdata < 0 || st.last_beat < 0) begin
        tb_error($sformatf("%s: no CompData to the target, or no last beat of the line", name));
        data_missing++;
      end else begin
        longint from;
        from = (st.answer > st.last_beat) ? st.answer : st.last_beat;
        data_values.push_back(st.compdata - from);
        note($sformatf("%s: request %0d, stash snoop %0d, pull %0d, last beat %0d, CompData %0d", name, st.request,
                       st.snoop, st.answer, st.last_beat, st.compdata));
      end
      expect_state(target, line, `GHA_ST_E);
      if (caches[target].get_state(line) != `GHA_ST_I) evict_line(target, line);
      wait_stashes_done();
    end
  endtask

  // Stashes into one full set, so that every new entry for the target
  // needs a victim recall. The stash snoop must still leave by t + 6 and
  // ahead of the recall's snoop.
  task automatic full_set_stashes();
    int ways;
    int set;
    line_t base;
    ways = gha_tb.SF_WAYS;
    base = 42'h2_7100;
    set = set_of(base);
    for (int way = 0; way < ways; way++) read_line(way % cfg.n_req, fresh_line_in_set(base, set));
    wait_stashes_done();
    expect_equal("lines held in the full set", set_lines[set].num(), ways);

    for (int round = 0; round < 6; round++) begin
      int kind;
      int writer;
      int target;
      int recall_snoop;
      line_t line;
      stash_trace_t st;
      string name;
      kind = (round % 2 == 0) ? STASH_WRITE_FULL : STASH_ONCE_SHARED;
      writer = (round + 1) % cfg.n_req;
      target = target_of(writer, round);
      line = fresh_line_in_set(base, set);
      name = $sformatf("full-set round %0d, %s from %0d to %0d", round, stash_kind_name(kind), writer, target);
      fig_clear();
      stash_request(writer, line, kind, target);
      wait_stashes_done();
      st = stash_trace(writer, line);
      if (!st.found) begin
        tb_error($sformatf("%s: no stash snoop", name));
        snoop_full_missing++;
        data_recall_missing++;
        continue;
      end
      snoop_full_values.push_back(st.snoop - st.request);

      // the recall's first snoop goes to a holder of another line of the set
      recall_snoop = -1;
      for (int i = 0; i < fig_log.size(); i++) begin
        if (fig_log[i].kind == FIG_SNP && fig_log[i].line != line && set_of(fig_log[i].line) == set) begin
          recall_snoop = i;
          break;
        end
      end
      if (recall_snoop < 0) tb_error($sformatf("%s: no recall snoop in the full set", name));
      else if (fig_log[recall_snoop].when < st.snoop) begin
        tb_error($sformatf("%s: the recall's snoop (cycle %0d) left before the stash snoop (cycle %0d)", name,
                           fig_log[recall_snoop].when, st.snoop));
      end
      if (!st.pulled || st.compdata < 0 || st.last_beat < 0) begin
        tb_error($sformatf("%s: no pull, CompData or last beat", name));
        data_recall_missing++;
      end else begin
        longint from;
        from = (st.answer > st.last_beat) ? st.answer : st.last_beat;
        data_recall_values.push_back(st.compdata - from);
        note($sformatf("%s: request %0d, stash snoop %0d, recall snoop %0d, pull %0d, last beat %0d, CompData %0d", name,
                       st.request, st.snoop, recall_snoop >= 0 ? fig_log[recall_snoop].when : -1, st.answer,
                       st.last_beat, st.compdata));
      end
      expect_state(target, line, `GHA_ST_E);
      if (set_lines.exists(set)) expect_equal({name, ": lines held in the set"}, set_lines[set].num(), ways);
    end
  endtask

  // A ReadShared of a third requester waits behind the stash. It sends its
  // first message by t + 16, t being the last of the target's answer, the B
  // and the last R beat.
  task automatic next_requests();
    for (int round = 0; round < 6; round++) begin
      int kind;
      int writer;
      int target;
      int reader;
      int first;
      int reader_req;
      longint from;
      line_t line;
      stash_trace_t st;
      string name;
      kind = (round % 2 == 0) ? STASH_WRITE_FULL : STASH_ONCE_SHARED;
      writer = round % cfg.n_req;
      target = target_of(writer, round);
      reader = (target + 1) % cfg.n_req;
      if (reader == writer) reader = (reader + 1) % cfg.n_req;
      cfg.stash_pull_pct = (round < 4) ? 100 : 0;
      line = fresh_random_line();
      name = $sformatf("next-request round %0d, %s from %0d to %0d, ReadShared from %0d", round, stash_kind_name(kind),
                       writer, target, reader);
      fig_clear();
      start_stash(writer, line, kind, target);
      while (fig_find(FIG_REQ, 0, -1, writer, -1, -1, 1, line) < 0) wait_cycles(1);
      do_load(reader, line);
      wait_line(reader, line);
      wait_line(writer, line);
      wait_stashes_done();
      st = stash_trace(writer, line);
      reader_req = fig_find(FIG_REQ, 0, -1, reader, -1, -1, 1, line);
      if (!st.found || reader_req < 0) begin
        tb_error($sformatf("%s: no stash snoop, or the ReadShared never arrived", name));
        next_missing++;
        continue;
      end
      from = st.pulled ? st.compack : st.answer;
      if (st.last_b > from) from = st.last_b;
      if (st.last_r > from) from = st.last_r;
      if (fig_log[reader_req].when > from) begin
        tb_error($sformatf("%s: the ReadShared arrived in cycle %0d, after the stash ended", name, fig_log[reader_req].when));
        next_missing++;
        continue;
      end
      first = -1;
      for (int i = reader_req; i < fig_log.size(); i++) begin
        if ((fig_log[i].kind == FIG_SNP || fig_log[i].kind == FIG_AR) && fig_log[i].line == line
            && fig_log[i].when > st.snoop && fig_log[i].htid != st.htid) begin
          first = i;
          break;
        end
      end
      if (first < 0) begin
        tb_error($sformatf("%s: no snoop or AR of the ReadShared", name));
        next_missing++;
      end else begin
        next_values.push_back(fig_log[first].when - from);
        note($sformatf("%s: %s, stash ends %0d, ReadShared's first message %0d", name,
                       st.pulled ? "pulled" : "declined", from, fig_log[first].when));
      end
      if (caches[target].get_state(line) != `GHA_ST_I) evict_line(target, line);
      if (caches[reader].get_state(line) != `GHA_ST_I) evict_line(reader, line);
      wait_stashes_done();
    end
    cfg.stash_pull_pct = 100;
  endtask

  // The same measure behind a WriteUniqueFull without a stash, whose bound
  // of 16 cycles after its B the specification gives as an example.
  task automatic plain_write_baseline();
    for (int round = 0; round < 2; round++) begin
      int writer;
      int reader;
      int dbid;
      int b;
      int first;
      line_t line;
      writer = round % cfg.n_req;
      reader = (writer + 2) % cfg.n_req;
      line = fresh_random_line();
      fig_clear();
      do_write_unique(writer, line, 1);
      while (fig_find(FIG_REQ, 0, -1, writer, -1, -1, 1, line) < 0) wait_cycles(1);
      do_load(reader, line);
      wait_line(reader, line);
      wait_line(writer, line);
      wait_stashes_done();
      dbid = fig_find(FIG_RSP_OUT, 0, int'(`GHA_RSP_DBID), writer);
      b = (dbid < 0) ? -1 : fig_find(FIG_B, dbid, -1, -1, fig_log[dbid].htid);
      first = -1;
      if (b >= 0) begin
        for (int i = b; i < fig_log.size(); i++) begin
          if ((fig_log[i].kind == FIG_SNP || fig_log[i].kind == FIG_AR) && fig_log[i].line == line) begin
            first = i;
            break;
          end
        end
      end
      if (first < 0) begin
        tb_error($sformatf("plain WriteUniqueFull round %0d: no B or no first message of the ReadShared", round));
        continue;
      end
      plain_values.push_back(fig_log[first].when - fig_log[b].when);
      note($sformatf("plain WriteUniqueFull round %0d from %0d, ReadShared from %0d: B %0d, ReadShared's first message %0d",
                     round, writer, reader, fig_log[b].when, fig_log[first].when));
      evict_line(reader, line);
      wait_stashes_done();
    end
  endtask

  task automatic run();
    longint worst;
    quiet_mesh(4);
    cfg.stash_pull_pct = 100;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();
    fig_logging = 1;

    lone_stashes();
    full_set_stashes();
    next_requests();
    plain_write_baseline();
    fig_logging = 0;

    latency_figure("stash_snoop_latency", snoop_values, snoop_missing, 6);
    latency_figure("stash_snoop_latency_full_set", snoop_full_values, snoop_full_missing, 6);
    latency_figure("stash_compdata_latency", data_values, data_missing, 4);
    worst = 0;
    foreach (data_recall_values[i]) if (data_recall_values[i] > worst) worst = data_recall_values[i];
    if (data_recall_values.size() == 0 || data_recall_missing > 0) begin
      tb_error($sformatf("stash_compdata_latency_recall: %0d measured, %0d missing", data_recall_values.size(),
                         data_recall_missing));
    end
    if (data_recall_values.size() > 0) figure_info("stash_compdata_latency_recall", real'(worst), "cycles");
    latency_figure("stash_next_request_latency", next_values, next_missing, 16);
    worst = 0;
    foreach (plain_values[i]) if (plain_values[i] > worst) worst = plain_values[i];
    if (plain_values.size() > 0) figure_info("write_unique_next_request_latency", real'(worst), "cycles");
    finish_test();
  endtask
endmodule
