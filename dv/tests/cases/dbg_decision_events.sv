// The trace sees HANDOFF, CHAIN_APPEND and RECALL in the cycle of their pipeline stage, with no offset
`include "gha_defs.vh"

// Every sample is stored while the trace sees two events, so each event bit
// can be set against the port log and the lanes of its own cycle.
module gha_tb_test;
  import gha_tb_pkg::*;

  longint first;

  `include "gha_tb_event_capture.svh"

  // HANDOFF in the handoff op's S1 sample and CHAIN_APPEND in the chained
  // TRK_ALLOC sample (S3), on a hot line
  task automatic chain_events();
    dbg_entry_t entries[$];
    longint seen[$];
    longint expected[$];
    line_t line;
    line = 42'h2B_0400;
    read_line(0, line);
    gha_tb.u_dbg.set_lane(1, `GHA_PRB_PIPE_ISSUE);
    gha_tb.u_dbg.set_comparator(0, 42'h0, 42'h0, dbg_cmp_cfg_value(4'(`GHA_OP_HANDOFF), 4'hF, 4'h0, 4'h0, 1));
    open_capture(`GHA_PRB_TRK_ALLOC, `GHA_EVT_CHAIN_APPEND, `GHA_EVT_HANDOFF);
    for (int r = 1; r < cfg.n_req; r++) void'(caches[r].store(line));
    for (int r = 1; r < cfg.n_req; r++) wait_line(r, line);
    close_capture(entries);

    event_cycles(entries, 0, seen);
    foreach (entries[i]) begin
      if (entries[i].bits[`GHA_LANE_VALID] && entries[i].bits[58]) expected.push_back(entries[i].when);
    end
    if (expected.size() == 0) tb_error("hot line: no request was chained");
    expect_cycles("CHAIN_APPEND with the chained allocations", seen, expected);

    event_cycles(entries, 1, seen);
    expected.delete();
    foreach (entries[i]) if (entries[i].bits[100]) expected.push_back(entries[i].when);
    if (expected.size() == 0) tb_error("hot line: no handoff op issued");
    expect_cycles("HANDOFF with the handoff ops", seen, expected);
  endtask

  // RECALL at the S5 of the miss that starts an idle victim's recall
  task automatic recall_events();
    dbg_entry_t entries[$];
    longint seen[$];
    longint expected[$];
    longint arrival;
    line_t base;
    line_t miss;
    int ways;
    base = 42'h2C_0800;
    ways = reg_ways();
    for (int i = 0; i < ways; i++) read_line(i % cfg.n_req, same_set_line(base, i));
    miss = same_set_line(base, ways);
    open_capture(`GHA_PRB_PIPE_DECIDE, `GHA_EVT_RECALL, `GHA_EVT_CYCLE);
    read_line(0, miss);
    close_capture(entries);
    port_cycles(`GHA_PRB_REQ_IN, first, dbg_samples.size(), -1, seen);
    if (seen.size() != 1) begin
      tb_error($sformatf("victim miss: %0d requests on the port", seen.size()));
      return;
    end
    arrival = seen[0];
    event_cycles(entries, 0, seen);
    expected.delete();
    expected.push_back(arrival + 5);
    expect_cycles("RECALL at the miss's S5", seen, expected);
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    chain_events();
    recall_events();
    finish_test();
  endtask
endmodule
