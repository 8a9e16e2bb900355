// A request for a victim line while the recall's memory write waits for a slow B
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int B_LATENCY = 600;

  // Fill one set with dirty lines of cache 1, miss into it from cache 2,
  // and send a request for the victim from `third` as soon as its recall
  // snoop is out.
  task automatic recall_then(string what, line_t base, int third, bit store, int reads);
    int ways;
    int waited;
    longint arrival;
    line_t miss;
    line_t victim;
    bit found;
    ways = (cfg.n_req > 4) ? 16 : 8;
    for (int i = 0; i < ways; i++) write_line(1, same_set_line(base, i));
    miss = same_set_line(base, ways);
    clear_logs();
    gha_tb.u_axi.b_seen.delete();
    do_load(2, miss);
    found = 0;
    waited = 0;
    while (!found && waited < 2000) begin
      wait_cycles(1);
      waited++;
      foreach (snoop_log[i]) begin
        if (!found && snoop_log[i].opcode == `GHA_SNP_CLEAN_INV && snoop_log[i].tgt == 1) begin
          found = 1;
          victim = snoop_log[i].line;
        end
      end
    end
    if (!found) begin
      tb_error($sformatf("%s: no recall snoop", what));
      return;
    end
    if (store) do_store(third, victim);
    else do_load(third, victim);
    arrival = -1;
    waited = 0;
    while (arrival < 0 && caches[third].line_busy(victim) && waited < 1000) begin
      wait_cycles(1);
      waited++;
      arrival = arrival_of(third, victim);
    end
    expect_equal({what, ": request for the victim at the home before the recall's B"},
                 arrival >= 0 && !gha_tb.u_axi.b_seen.exists(victim), 1);
    wait_line(2, miss, 5 * B_LATENCY);
    wait_line(third, victim, 5 * B_LATENCY);
    expect_equal({what, ": victim written once"}, writes_of(victim), 1);
    expect_equal({what, ": victim reads"}, reads_of(victim), reads);
    expect_state(1, victim, `GHA_ST_I);
    expect_state(third, victim, store ? `GHA_ST_M : `GHA_ST_E);
  endtask

  task automatic run();
    cfg.capacity = 64;
    cfg.miss_queue = 8;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_axi.write_latency = B_LATENCY;
    gha_tb.u_axi.latency_jitter = 0;
    recall_then("ReadShared of the victim", 42'h14_0100, 3, 0, 1);
    recall_then("ReadUnique of the victim", 42'h15_0200, 3, 1, 1);
    finish_test();
  endtask
endmodule
