// The example program as a checker: FAILED exactly when the window is missed
`include "gha_defs.vh"

// Event1 and Event2 are comparator matches on ReadShared requests, told
// apart by line address bits 41:36. The trace stores every sample, so the
// engine state of each cycle around the window is compared.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [5:0] EVENT1 = 6'h31;
  localparam logic [5:0] EVENT2 = 6'h32;

  function automatic int entry_state(const ref dbg_entry_t entries[$], input longint when);
    foreach (entries[i]) if (entries[i].when == when) return int'(entries[i].bits[98:96]);
    return -1;
  endfunction

  task automatic run_case(string name, int offsets[$], logic [5:0] tags[$], bit expect_hit);
    longint seen[$];
    longint closes;
    dbg_entry_t entries[$];
    logic [31:0] engine;
    gha_tb.u_dbg.run_example(name, offsets, tags, 4'b0000, seen, engine, entries);

    // the outcome that the example table gives
    if (engine[9] === expect_hit) begin
      tb_error($sformatf("%s: FAILED is %b, expected %b", name, engine[9], !expect_hit));
    end
    if (engine[8] !== 1'b0) tb_error($sformatf("%s: TRIGGERED set by a program with no TRIGGER action", name));
    closes = expect_hit ? seen[seen.size()-1] : seen[0] + 10;
    if (entry_state(entries, closes) != 1 || entry_state(entries, closes + 1) != 0) begin
      tb_error($sformatf(
               "%s: engine state %0d in cycle %0d and %0d after it, expected the window to close there",
               name,
               entry_state(
                   entries, closes
               ),
               closes,
               entry_state(
                   entries, closes + 1
               )
               ));
    end
  endtask

  task automatic hit_case(int last);
    int offsets[$];
    logic [5:0] tags[$];
    offsets.push_back(0);
    tags.push_back(EVENT1);
    for (int i = 1; i <= 4; i++) begin
      offsets.push_back(i * (last - 1) / 4);
      tags.push_back(EVENT2);
    end
    offsets.push_back(last);
    tags.push_back(EVENT2);
    run_case($sformatf("fifth Event2 at t + %0d", last), offsets, tags, 1);
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
    gha_tb.u_dbg.set_comparator(0, {EVENT1, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(
                                `GHA_REQ_READ_SHARED, 4'hF, 4'h0, 4'h0, 0));
    gha_tb.u_dbg.set_comparator(1, {EVENT2, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(
                                `GHA_REQ_READ_SHARED, 4'hF, 4'h0, 4'h0, 0));
    gha_tb.u_dbg.program_example(0, 1, 1);

    for (int last = 5; last <= 10; last++) hit_case(last);
    run_case("only four Event2", '{0, 2, 4, 6, 8}, '{EVENT1, EVENT2, EVENT2, EVENT2, EVENT2}, 0);
    run_case("four Event2 ending at t + 10", '{0, 7, 8, 9, 10}, '{EVENT1, EVENT2, EVENT2, EVENT2, EVENT2}, 0);
    run_case("fifth Event2 at t + 11", '{0, 1, 2, 3, 4, 11}, '{EVENT1, EVENT2, EVENT2, EVENT2, EVENT2, EVENT2}, 0);
    run_case("Event1 again, fifth Event2 late for the first", '{0, 4, 8, 9, 10, 11, 12},
             '{EVENT1, EVENT1, EVENT2, EVENT2, EVENT2, EVENT2, EVENT2}, 0);
    run_case("Event1 again, fifth Event2 in the first window", '{0, 1, 2, 3, 4, 5, 6},
             '{EVENT1, EVENT2, EVENT2, EVENT2, EVENT1, EVENT2, EVENT2}, 1);

    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
