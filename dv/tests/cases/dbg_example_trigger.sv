// The example program as a trigger: Event1 then the fifth Event2 within ten cycles
`include "gha_defs.vh"

// Event1 and Event2 are comparator matches on ReadShared requests, told
// apart by line address bits 41:36.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [5:0] EVENT1 = 6'h31;
  localparam logic [5:0] EVENT2 = 6'h32;

  task automatic run_case(string name, int offsets[$], logic [5:0] tags[$], bit expect_hit);
    longint seen[$];
    dbg_entry_t entries[$];
    logic [31:0] engine;
    gha_tb.u_dbg.run_example(name, offsets, tags, 4'b0001, seen, engine, entries);

    // the outcome that the example table gives
    if (engine[8] !== expect_hit) tb_error($sformatf("%s: TRIGGERED is %b, expected %b", name, engine[8], expect_hit));
    if (engine[9] !== 1'b0) tb_error($sformatf("%s: FAILED set by a program with no FAIL action", name));
    if (expect_hit) begin
      if (entries.size() == 0 || !entries[entries.size()-1].bits[99]) begin
        tb_error($sformatf("%s: the last trace entry is not the trigger sample", name));
      end else if (entries[entries.size()-1].when != seen[seen.size()-1]) begin
        tb_error($sformatf(
                 "%s: trigger sample of cycle %0d, the fifth Event2 was in cycle %0d",
                 name,
                 entries[entries.size()-1].when,
                 seen[seen.size()-1]
                 ));
      end else begin
        note($sformatf("%s: trigger on the Event2 of cycle t + %0d", name, seen[seen.size()-1] - seen[0]));
      end
    end
  endtask

  // Event1 at offset 0 and five Event2, the fifth at offset `last`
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
    gha_tb.u_dbg.program_example(0, 1, 0);

    // A fifth Event2 needs five samples after Event1, so t + 5 is the first
    // cycle that can hit.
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
