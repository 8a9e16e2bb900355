// Stashes and the target's domain exit: an exit accepted after the stash's
// decision waits for the stash, a leaving target declines, and the exit
// walk's recall of the stash's line is ordered behind the stash
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int TARGET = 2;

  task automatic run();
    line_t line;
    int waited;
    longint b_cycle;
    port_stash_t st;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h6_C000;

    // The target pulls and starts its exit while its CompData is on the way.
    // Its Evict of the line waits behind the stash, whose B is late, and
    // DomainExit follows the Evict.
    caches[TARGET].pull_pct = 100;
    mesh.cache_extra_lat[CLS_DAT][TARGET] = 100;
    gha_tb.u_axi.write_latency = 400;
    gha_tb.u_axi.latency_jitter = 0;
    gha_tb.u_axi.b_seen.delete();
    clear_logs();
    send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
    waited = 0;
    while (caches[TARGET].stashes.num() == 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    start_exit(TARGET, 0);
    b_cycle = -1;
    while (caches[TARGET].phase != PHASE_OFFLINE && waited < 20000) begin
      wait_cycles(1);
      waited++;
      if (b_cycle < 0 && gha_tb.u_axi.b_seen.exists(line)) b_cycle = cycle;
    end
    wait_exit(TARGET);
    mesh.cache_extra_lat[CLS_DAT][TARGET] = 0;
    gha_tb.u_axi.write_latency = 20;
    gha_tb.u_axi.latency_jitter = 4;
    wait_stash_done(line);
    expect_stash("exit after a pull", line, TARGET, `GHA_SNP_STASH_UNIQUE, 1, `GHA_ST_E, 0);
    if (b_cycle < 0 || dom_ack_fall[TARGET] <= b_cycle) begin
      tb_error($sformatf("exit after a pull: dom_ack fell in cycle %0d, the stash's B came in cycle %0d",
                         dom_ack_fall[TARGET], b_cycle));
    end
    enter_domain(TARGET);
    line++;

    // The target's DomainExit arrives late, after the stash's decision, and the leaving target declines.
    caches[TARGET].pull_pct = 100;
    mesh.home_extra_lat[CLS_REQ][TARGET] = 60;
    clear_logs();
    send_stash(WRITER, line, STASH_WRITE_PTL, TARGET);
    waited = 0;
    while (arrival_of(WRITER, line) < 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    start_exit(TARGET, 0);
    wait_exit(TARGET);
    mesh.home_extra_lat[CLS_REQ][TARGET] = 0;
    wait_stash_done(line);
    expect_stash("leaving target", line, TARGET, `GHA_SNP_STASH_UNIQUE, 0);
    if (last_stash(line, st) && dom_ack_fall[TARGET] <= st.answered) begin
      tb_error($sformatf("leaving target: dom_ack fell in cycle %0d, before the decline in cycle %0d", dom_ack_fall[TARGET],
                         st.answered));
    end
    enter_domain(TARGET);
    line++;

    // Requester 1 holds the line in S and leaves, keeping it for the walk,
    // while a StashOnceShared to the target waits 8,000 cycles for its answer,
    // longer than a pass of the walk in either build.
    read_line(0, line);
    read_line(1, line);
    evict_line(0, line);
    caches[TARGET].pull_pct = 100;
    caches[TARGET].stash_delay = 8000;
    clear_logs();
    send_stash(3, line, STASH_ONCE_SHARED, TARGET);
    waited = 0;
    while (stash_snoop_index(line) < 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    start_exit(1, 100);
    wait_exit(1);
    caches[TARGET].stash_delay = 0;
    wait_stash_done(line);
    expect_stash("walk recall behind a stash", line, TARGET, `GHA_SNP_STASH_SHARED, 1, `GHA_ST_S);
    expect_equal("walk recall behind a stash: recall of requester 1", snoops_seen(line, `GHA_SNP_CLEAN_INV, 1), 1);
    if (last_stash(line, st)) begin
      foreach (snoop_log[i]) begin
        if (snoop_log[i].line == line && snoop_log[i].tgt == 1 && snoop_log[i].when <= st.acked) begin
          tb_error($sformatf("walk recall behind a stash: recall in cycle %0d, before the stash ended in cycle %0d",
                             snoop_log[i].when, st.acked));
        end
        // the walk reached the line during the stash, so its recall leaves soon after the stash's end
        if (snoop_log[i].line == line && snoop_log[i].tgt == 1 && snoop_log[i].when > st.acked + 100) begin
          tb_error($sformatf("walk recall behind a stash: recall in cycle %0d, %0d cycles after the stash ended",
                             snoop_log[i].when, snoop_log[i].when - st.acked));
        end
      end
    end
    expect_entry("walk recall behind a stash", line, bit_of(TARGET), -1);
    enter_domain(1);

    stash_counters_check("stashes and exits", 0, 3);
    finish_test();
  endtask
endmodule
