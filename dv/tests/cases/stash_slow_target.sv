// A stash target that answers late delays neither the writer's Comp nor a
// read of another line: the same rounds with prompt and with slow targets
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  localparam int ROUNDS = 8;
  // extra cycles on the slow target's answers toward the home
  localparam int SLOW = 300;

  longint comp_latency[2][ROUNDS];
  longint read_latency[2][ROUNDS];
  bit measured[2][ROUNDS];

  task automatic send_write(int writer, line_t line, bit full, int target);
    while (!caches[writer].write_unique(line, full, 1, 4'(target))) wait_cycles(1);
  endtask

  // One round: a WriteUnique with a stash, and a ReadShared of another line
  // from a third requester as soon as the write is on the port.
  task automatic round(int slow, int index);
    int writer;
    int target;
    int reader;
    bit full;
    bit pull;
    line_t line;
    line_t other;
    int read_req;
    int read_data;
    stash_trace_t st;
    string name;
    full = (index % 2 == 0);
    pull = ((index / 2) % 2 == 0);
    writer = index % cfg.n_req;
    target = (writer + 1 + index % (cfg.n_req - 1)) % cfg.n_req;
    reader = (target + 1) % cfg.n_req;
    if (reader == writer) reader = (reader + 1) % cfg.n_req;
    line = fresh_random_line();
    other = fresh_random_line();
    name = $sformatf("%s round %0d, %s from %0d to %0d (%s), ReadShared from %0d", slow ? "slow" : "prompt", index,
                     stash_kind_name(full ? STASH_WRITE_FULL : STASH_WRITE_PTL), writer, target,
                     pull ? "pulls" : "declines", reader);
    cfg.stash_pull_pct = pull ? 100 : 0;
    mesh.home_extra_lat[CLS_RSP][target] = slow ? SLOW : 0;
    fig_clear();
    send_write(writer, line, full, target);
    while (fig_find(FIG_REQ, 0, -1, writer, -1, -1, 1, line) < 0) wait_cycles(1);
    do_load(reader, other);
    wait_line(reader, other);
    wait_line(writer, line);
    wait_stashes_done();
    mesh.home_extra_lat[CLS_RSP][target] = 0;

    st = stash_trace(writer, line);
    read_req = fig_find(FIG_REQ, 0, -1, reader, -1, -1, 1, other);
    read_data = (read_req < 0) ? -1 : fig_find(FIG_DAT_OUT, read_req, -1, reader);
    if (!st.found || st.answer < 0 || st.writer_comp < 0 || read_data < 0) begin
      tb_error($sformatf("%s: stash snoop %0d, answer %0d, writer's Comp %0d, read data %0d", name, st.found, st.answer,
                         st.writer_comp, read_data));
      return;
    end
    if (st.pulled != pull) tb_error($sformatf("%s: the target %s", name, st.pulled ? "pulled" : "declined"));
    if (slow && st.answer <= st.writer_comp) begin
      tb_error($sformatf("%s: the slow target answered in cycle %0d, before the writer's Comp in cycle %0d", name,
                         st.answer, st.writer_comp));
    end
    comp_latency[slow][index] = st.writer_comp - st.request;
    read_latency[slow][index] = fig_log[read_data].when - fig_log[read_req].when;
    measured[slow][index] = 1;
    note($sformatf("%s: writer's Comp after %0d cycles, target's answer after %0d, other line's CompData after %0d", name,
                   comp_latency[slow][index], st.answer - st.request, read_latency[slow][index]));
    if (caches[target].get_state(line) != `GHA_ST_I) evict_line(target, line);
    evict_line(reader, other);
    wait_stashes_done();
  endtask

  task automatic run();
    longint worst[2];
    longint worst_read[2];
    int slower_comp;
    int slower_read;
    int equal;
    int missing;
    quiet_mesh(4);
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();
    fig_logging = 1;
    for (int slow = 0; slow < 2; slow++) for (int index = 0; index < ROUNDS; index++) round(slow, index);
    fig_logging = 0;
    cfg.stash_pull_pct = 70;

    // each slow round against its prompt twin
    slower_comp = 0;
    slower_read = 0;
    equal = 0;
    missing = 0;
    worst = '{0, 0};
    worst_read = '{0, 0};
    for (int index = 0; index < ROUNDS; index++) begin
      if (!measured[0][index] || !measured[1][index]) begin
        missing++;
        continue;
      end
      for (int slow = 0; slow < 2; slow++) begin
        if (comp_latency[slow][index] > worst[slow]) worst[slow] = comp_latency[slow][index];
        if (read_latency[slow][index] > worst_read[slow]) worst_read[slow] = read_latency[slow][index];
      end
      if (comp_latency[1][index] > comp_latency[0][index]) slower_comp++;
      if (read_latency[1][index] > read_latency[0][index]) slower_read++;
      if (comp_latency[1][index] > comp_latency[0][index] || read_latency[1][index] > read_latency[0][index]) begin
        tb_error($sformatf("round %0d: writer's Comp after %0d cycles with a slow target, %0d with a prompt one; other line's read %0d and %0d",
                           index, comp_latency[1][index], comp_latency[0][index], read_latency[1][index],
                           read_latency[0][index]));
      end
      if (comp_latency[1][index] == comp_latency[0][index]) equal++;
    end
    note($sformatf("%0d rounds compared, %0d missing, writer's Comp slower with the slow target in %0d and equal in %0d, other line's read slower in %0d",
                   ROUNDS - missing, missing, slower_comp, equal, slower_read));
    if (missing > 0) tb_error($sformatf("%0d rounds were not measured", missing));
    figure_info("stash_writer_comp_prompt", real'(worst[0]), "cycles");
    figure("stash_writer_comp_slow", real'(worst[1]), "cycles", missing == 0 && slower_comp == 0);
    figure_info("stash_other_read_prompt", real'(worst_read[0]), "cycles");
    figure("stash_other_read_slow", real'(worst_read[1]), "cycles", missing == 0 && slower_read == 0);
    finish_test();
  endtask
endmodule
