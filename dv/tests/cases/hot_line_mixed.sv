// Every requester keeps a ReadUnique of one hot line waiting while read
// misses to other lines arrive; the misses must not queue behind the hot line
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t hot;
    line_t next_miss;
    longint single;
    longint worst_other;
    longint worst_issue;
    int ar_seen;
    longint sum_other;
    int count_other;
    int hot_done;
    done_record_t done;
    hot = 42'h71_0000;
    next_miss = 42'h72_0000;
    cfg.capacity = 8;
    quiet_mesh(3);
    gha_tb.u_axi.read_latency = 20;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();

    // single handoff: a lone ReadUnique served by a forward
    write_line(0, hot + 1);
    write_line(1, hot + 1);
    done = last_done(1, hot + 1);
    if (!done.fwd) tb_error("the single handoff was not a forward");
    single = done.done - done.issued;
    done_log.delete();

    // hot line and misses together; a miss's issue latency runs from its
    // arrival on the request port to its AR
    worst_issue = 0;
    ar_seen = ar_log.size();
    for (int t = 0; t < 2000; t++) begin
      while (ar_seen < ar_log.size()) begin
        line_t line;
        line = ar_log[ar_seen].line;
        if (line != hot && port_check.line_queue.exists(line)) begin
          longint issue;
          issue = ar_log[ar_seen].when - port_check.live[port_check.line_queue[line][0]].arrival;
          if (issue > worst_issue) worst_issue = issue;
        end
        ar_seen++;
      end
      for (int r = 0; r < cfg.n_req; r++) if (!caches[r].line_busy(hot)) void'(caches[r].store(hot));
      if (t % 4 == 0) begin
        int cache;
        cache = $urandom % cfg.n_req;
        if (caches[cache].load(next_miss)) next_miss++;
      end
      wait_cycles(1);
    end
    wait_idle();

    worst_other = 0;
    sum_other = 0;
    count_other = 0;
    hot_done = 0;
    foreach (done_log[i]) begin
      if (done_log[i].line == hot) begin
        hot_done++;
      end else if (done_log[i].op == `GHA_REQ_READ_SHARED) begin
        if (done_log[i].done - done_log[i].issued > worst_other) worst_other = done_log[i].done - done_log[i].issued;
        sum_other += done_log[i].done - done_log[i].issued;
        count_other++;
      end
    end
    note($sformatf("%0d hot-line ReadUniques, %0d misses, single handoff %0d cycles", hot_done, count_other, single));
    figure_info("hot_line_mixed_miss_mean_latency", real'(sum_other) / real'(count_other), "cycles");
    figure_info("hot_line_mixed_miss_worst_latency", real'(worst_other), "cycles");
    figure_info("hot_line_mixed_miss_worst_issue", real'(worst_issue), "cycles");
    // A miss held behind the hot line would wait for its whole chain of
    // N_REQ handoffs, so that is the bound on its issue latency.
    if (worst_issue > cfg.n_req * single) begin
      tb_error($sformatf("a miss waited %0d cycles for its AR, longer than %0d handoffs of the hot line (%0d cycles)",
                         worst_issue, cfg.n_req, cfg.n_req * single));
    end
    if (hot_done < 4 * cfg.n_req) tb_error($sformatf("only %0d hot-line requests finished", hot_done));
    if (count_other < 200) tb_error($sformatf("only %0d misses finished", count_other));
    finish_test();
  endtask
endmodule
