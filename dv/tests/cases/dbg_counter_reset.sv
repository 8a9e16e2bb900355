// Trigger counters reset by a taken branch while they count, against the model
`include "gha_defs.vh"

// Counter 0 counts the cycles since the last ReadShared, which resets it,
// and the program triggers once it reaches its compare value. Counter 1
// counts the ReadShared requests in the same branch that resets counter 0.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int QUIET_LIMIT = 12;

  task automatic program_quiet_trigger();
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.set_counter(0, 0, 0, 32'(QUIET_LIMIT));
    gha_tb.u_dbg.set_counter(1, 1, 0, 32'hFFFF_FFFF);
    // state 0 waits for the first match
    gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h01, 8'h0, 2, 2'b11, 2'b10, 0, 0));
    // state 2: a match resets counter 0 and counts in counter 1, a hit of
    // counter 0 triggers, and any other sample counts a cycle
    gha_tb.u_dbg.write(reg_dbg_branch(2, 0), dbg_branch_value(8'h01, 8'h0, 2, 2'b01, 2'b10, 0, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(2, 1), dbg_branch_value(8'h10, 8'h0, 1, 2'b00, 2'b00, 1, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(2, 2), dbg_branch_value(8'h00, 8'h0, 2, 2'b00, 2'b01, 0, 0));
    // state 1: both counters reset on every sample
    gha_tb.u_dbg.write(reg_dbg_branch(1, 0), dbg_branch_value(8'h00, 8'h0, 1, 2'b11, 2'b11, 0, 0));
  endtask

  task automatic run_case(string name, int offsets[$], bit expect_trigger);
    longint first;
    longint seen[$];
    logic [5:0] tags[$];
    logic [31:0] value;
    logic [31:0] status;
    dbg_entry_t entries[$];
    foreach (offsets[i]) tags.push_back(6'h21);
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.arm();
    gha_tb.u_dbg.start_trace(1, 0, 4'h0, 0);
    wait_cycles(4);
    fork
      gha_tb.u_dbg.send_pattern(offsets, tags, seen);
      // engine reads while the counters count and reset
      for (int i = 0; i < 8; i++) begin
        gha_tb.u_dbg.read(reg_dbg_cnt_val(0), value);
        gha_tb.u_dbg.read(reg_dbg_cnt_val(1), value);
        gha_tb.u_dbg.read(REG_DBG_TRIG_STATUS, value);
      end
    join
    wait_idle();
    wait_cycles(20);
    gha_tb.u_dbg.read(REG_DBG_TRIG_STATUS, value);
    if (value[8] !== expect_trigger) tb_error($sformatf("%s: TRIGGERED %b, expected %b", name, value[8], expect_trigger));
    gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, status);
    if (!status[2]) begin
      gha_tb.u_dbg.stop_trace();
      wait_cycles(DBG_STOP_LATENCY + 4);
    end
    gha_tb.u_dbg.read_trace(entries, status);
    gha_tb.u_dbg.check_run(name, first, 1, entries, status);
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
    gha_tb.u_dbg.set_comparator(0, 42'h0, 42'h0, dbg_cmp_cfg_value(`GHA_REQ_READ_SHARED, 4'hF, 4'h0, 4'h0, 0));
    program_quiet_trigger();

    // gaps below the limit keep resetting counter 0, then the long gap triggers
    run_case("gaps of 3 to 11 cycles", '{0, 3, 8, 15, 26, 30, 41}, 1);
    // requests every cycle reset it in consecutive samples
    run_case("requests a cycle", '{0, 1, 2, 3, 4, 5, 6, 7}, 1);
    // a request at exactly the limit and one just after
    run_case("gaps at the limit", '{0, 12, 25, 37}, 1);

    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
