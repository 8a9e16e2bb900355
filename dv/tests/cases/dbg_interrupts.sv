// TRIGGER, CHECKER_FAIL and TRACE_DONE interrupts: raw bits by the cycle, status, enables and irq
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [5:0] MARK = 6'h2B;
  localparam logic [31:0] DEBUG_BITS = 32'h70;

  // Program: the first marked request triggers, the second fails, then the
  // engine parks in state 2. The trace stops on the trigger sample.
  task automatic prepare(output longint first);
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h01, 8'h0, 1, 2'b00, 2'b00, 1, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(1, 0), dbg_branch_value(8'h01, 8'h0, 2, 2'b00, 2'b00, 0, 1));
    gha_tb.u_dbg.write(REG_INT_STATUS, 32'h1FF);
    gha_tb.u_dbg.arm();
    gha_tb.u_dbg.start_trace(1, 0, 4'b0001, 0);
    wait_cycles(4);
  endtask

  // one marked request; returns the cycle it was on the port
  task automatic mark(output longint when);
    longint seen[$];
    gha_tb.u_dbg.send_pattern('{0}, '{MARK}, seen);
    when = seen[0];
  endtask

  // first cycle from `from` in which irq was high, or -1
  function automatic longint irq_rise(longint from);
    for (longint t = from; t < dbg_samples.size(); t++) if (dbg_samples[t].irq) return t;
    return -1;
  endfunction

  function automatic longint irq_last_high(longint from);
    longint last;
    last = -1;
    for (longint t = from; t < dbg_samples.size(); t++) if (dbg_samples[t].irq) last = t;
    return last;
  endfunction

  // A raw bit read one cycle early and in the cycle that the
  // specification gives for it, each in a round of its own.
  task automatic raw_edge(string what, int bit_index, bit second_mark, int delay);
    longint first;
    longint when;
    logic [31:0] value;
    for (int early = 1; early >= 0; early--) begin
      prepare(first);
      if (second_mark) begin
        mark(when);
        wait_cycles(10);
      end
      fork
        mark(when);
        begin
          @(gha_tb.u_dbg.sampled);
          while (!marked_since(first, second_mark)) @(gha_tb.u_dbg.sampled);
          gha_tb.u_dbg.read_at(REG_INT_RAW, last_mark(first) + delay - early, value);
          if (value[bit_index] !== !early) begin
            tb_error($sformatf(
                     "%s: INT_RAW bit %0d is %b in cycle t + %0d", what, bit_index, value[bit_index], delay - early));
          end
        end
      join
      wait_idle();
    end
  endtask

  // whether the request that the round waits for has been on the port
  function automatic bit marked_since(longint from, bit second);
    int found;
    found = 0;
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] lane;
      lane = dbg_samples[t].group[`GHA_PRB_REQ_IN];
      if (lane[`GHA_LANE_VALID] && lane[`GHA_LANE_LINE] >> 36 == MARK) found++;
    end
    return found > int'(second);
  endfunction

  function automatic longint last_mark(longint from);
    longint last;
    last = -1;
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] lane;
      lane = dbg_samples[t].group[`GHA_PRB_REQ_IN];
      if (lane[`GHA_LANE_VALID] && lane[`GHA_LANE_LINE] >> 36 == MARK) last = t;
    end
    return last;
  endfunction

  task automatic expect_irq(string what, longint event_at, longint from);
    longint rise;
    rise = irq_rise(from);
    if (rise < 0) tb_error($sformatf("%s: irq never rose", what));
    else if (rise < event_at || rise > event_at + 4) begin
      tb_error($sformatf("%s: irq rose in cycle %0d, the source was set in cycle %0d", what, rise, event_at));
    end
  endtask

  task automatic clear_and_check(string what, logic [31:0] bits);
    longint cleared;
    logic [31:0] value;
    gha_tb.u_dbg.write(REG_INT_STATUS, bits);
    cleared = gha_tb.u_dbg.now();
    wait_cycles(8);
    if (irq_last_high(cleared) > cleared + 4) begin
      tb_error(
          $sformatf(
          "%s: irq still high in cycle %0d, the clear completed in cycle %0d", what, irq_last_high(cleared), cleared));
    end
    gha_tb.u_dbg.read(REG_INT_RAW, value);
    if ((value & bits) != 0) tb_error($sformatf("%s: INT_RAW %h after clearing %h", what, value, bits));
  endtask

  task automatic run();
    longint first;
    longint trigger_at;
    longint fail_at;
    longint stop_at;
    logic [31:0] value;
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
    gha_tb.u_dbg.set_comparator(0, {MARK, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(4'h0, 4'h0, 4'h0, 4'h0, 0));

    // raw bits by the cycle: TRIGGER and FAIL from t + 6, TRACE_DONE from t + 7
    raw_edge("TRIGGER", INT_TRIGGER, 0, 6);
    raw_edge("TRACE_DONE after the trigger", INT_TRACE_DONE, 0, 7);
    raw_edge("CHECKER_FAIL", INT_CHECKER_FAIL, 1, 6);

    // each source alone enabled: irq, INT_STATUS and the clear
    for (int source = INT_TRIGGER; source <= INT_TRACE_DONE; source++) begin
      gha_tb.u_dbg.write(REG_INT_STATUS, DEBUG_BITS);
      gha_tb.u_dbg.write(REG_INT_ENABLE, 32'h5 | (32'h1 << source));
      prepare(first);
      first = gha_tb.u_dbg.now();
      mark(trigger_at);
      wait_cycles(10);
      mark(fail_at);
      wait_cycles(12);
      gha_tb.u_dbg.read(REG_INT_RAW, value);
      expect_equal($sformatf("INT_RAW debug bits, source %0d enabled", source), value & DEBUG_BITS, DEBUG_BITS);
      gha_tb.u_dbg.read(REG_INT_STATUS, value);
      expect_equal($sformatf("INT_STATUS, source %0d enabled", source), value, 32'h1 << source);
      expect_irq($sformatf("source %0d", source),
                 (source == INT_CHECKER_FAIL ? fail_at : trigger_at) + (source == INT_TRACE_DONE ? 7 : 6), first);
      clear_and_check($sformatf("source %0d", source), 32'h1 << source);
      if (irq_rise(gha_tb.u_dbg.now() - 2) >= 0) tb_error("irq high with its source cleared");
      gha_tb.u_dbg.write(REG_INT_STATUS, DEBUG_BITS);
    end

    // no source while disabled raises irq; the raw bits still set
    gha_tb.u_dbg.write(REG_INT_ENABLE, 32'h5);
    prepare(first);
    first = gha_tb.u_dbg.now();
    mark(trigger_at);
    wait_cycles(12);
    gha_tb.u_dbg.read(REG_INT_RAW, value);
    expect_equal("INT_RAW with debug interrupts disabled", value & DEBUG_BITS, 32'h50);
    if (irq_rise(first) >= 0) tb_error("irq rose with every debug interrupt disabled");
    gha_tb.u_dbg.write(REG_INT_STATUS, DEBUG_BITS);

    // TRACE_DONE for a full buffer and for STOP, 7 cycles after the last sample
    gha_tb.u_dbg.write(REG_INT_ENABLE, 32'h5 | (32'h1 << INT_TRACE_DONE));
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.write(REG_INT_STATUS, DEBUG_BITS);
    gha_tb.u_dbg.start_trace(0, 0, 4'h0, 0);
    stop_at = gha_tb.u_dbg.last_effect() + DBG_DEPTH - 1;
    wait_cycles(DBG_DEPTH + 20);
    expect_irq("trace full", stop_at + 7, first);
    clear_and_check("trace full", 32'h1 << INT_TRACE_DONE);

    gha_tb.u_dbg.start_trace(1, 0, 4'h0, 0);
    wait_cycles(50);
    first = gha_tb.u_dbg.now();
    gha_tb.u_dbg.stop_trace();
    stop_at = gha_tb.u_dbg.now();
    wait_cycles(20);
    expect_irq("trace stopped by command", stop_at + 7, first);
    clear_and_check("trace stopped by command", 32'h1 << INT_TRACE_DONE);

    // STOP with no capture running sets nothing
    first = gha_tb.u_dbg.now();
    gha_tb.u_dbg.stop_trace();
    wait_cycles(20);
    gha_tb.u_dbg.read(REG_INT_RAW, value);
    expect_equal("TRACE_DONE after a STOP with no capture", value[INT_TRACE_DONE], 0);
    if (irq_rise(first) >= 0) tb_error("irq rose on a STOP with no capture running");

    gha_tb.u_dbg.write(REG_INT_ENABLE, 32'h5);
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
