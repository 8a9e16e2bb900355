// Events next to the cycle of EVC_CTRL.CLEAR and FREEZE: port events, ERROR, CHAIN_APPEND and HANDOFF
`include "gha_defs.vh"

// A clear or freeze whose write completes in cycle c acts on the events of
// cycle c on, because a counter adds each event one cycle after it happens.
// A rogue SnpResp in cycle t is a SNP_RESP event in t and an error event in
// t + 1. The flit is moved across the cycle of a clear and of a freeze, and
// the counters must hold exactly the events that the rule gives. The chain
// events are located by a trace of every sample during a hot line, because
// the trace and the counters see an event in the same cycle.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int COUNTER_RESP = 0;
  localparam int COUNTER_ERROR = 1;
  localparam int COUNTER_CYCLE = 2;
  localparam int COUNTER_APPEND = 3;
  localparam int COUNTER_HANDOFF = 4;
  localparam int ERROR_DELAY = ERR_EVENT_DELAY;
  localparam int ADD_DELAY = EVC_ADD_DELAY;

  int htid_serial;
  // positions of the flit against the control write that the sweep reached
  int reached_clear [int];
  int reached_freeze[int];

  function automatic flit_t rogue_response();
    flit_t response;
    response = '0;
    response.cls = CLS_RSP;
    response.opcode = `GHA_RSP_SNP_RESP;
    response.src = 4'd1;
    response.htid = 7'(first_shared_htid() + htid_serial % 8);
    htid_serial++;
    return response;
  endfunction

  function automatic longint response_cycle(longint from);
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] lane;
      lane = dbg_samples[t].group[`GHA_PRB_RSP_IN];
      if (lane[`GHA_LANE_VALID]) return t;
    end
    return -1;
  endfunction

  // Write EVC_CTRL and send the rogue flit `delay` cycles after the write
  // starts. Returns the cycle in which the write completed.
  task automatic control_with_flit(logic [31:0] value, int delay, output longint done);
    fork
      begin
        gha_tb.u_apb.write(REG_EVC_CTRL, value);
        done = gha_tb.u_dbg.now();
      end
      begin
        wait_cycles(delay);
        mesh.rogue[CLS_RSP].push_back(rogue_response());
      end
    join
  endtask

  task automatic read_counts(output logic [31:0] resp, output logic [31:0] errors, output logic [31:0] cycles);
    gha_tb.u_apb.read(reg_evc_lo(COUNTER_RESP), resp);
    gha_tb.u_apb.read(reg_evc_lo(COUNTER_ERROR), errors);
    gha_tb.u_apb.read(reg_evc_lo(COUNTER_CYCLE), cycles);
  endtask

  // an event of cycle `happens` added `delay` cycles later, between a clear and a freeze
  function automatic bit counted(longint happens, int delay, longint clear_done, longint freeze_done);
    return happens + delay > clear_done && happens + delay <= freeze_done;
  endfunction

  task automatic check_window(string what, longint from, longint clear_done, longint freeze_done);
    logic [31:0] resp;
    logic [31:0] errors;
    logic [31:0] cycles;
    longint flit;
    read_counts(resp, errors, cycles);
    flit = response_cycle(from);
    if (flit < 0) begin
      tb_error($sformatf("%s: the rogue SnpResp never reached the port", what));
      return;
    end
    expect_equal($sformatf(
                 "%s, flit in cycle %0d, clear in %0d, freeze in %0d: CYCLE", what, flit, clear_done, freeze_done),
                 cycles, freeze_done - clear_done);
    expect_equal($sformatf(
                 "%s, flit in cycle %0d, clear in %0d, freeze in %0d: SNP_RESP", what, flit, clear_done, freeze_done),
                 resp, counted(flit, ADD_DELAY, clear_done, freeze_done));
    expect_equal($sformatf(
                 "%s, flit in cycle %0d, clear in %0d, freeze in %0d: ERROR", what, flit, clear_done, freeze_done),
                 errors, counted(flit + ERROR_DELAY, ADD_DELAY, clear_done, freeze_done));
  endtask

  task automatic clear_sweep(int delay);
    longint from;
    longint clear_done;
    longint freeze_done;
    from = gha_tb.u_dbg.now();
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    control_with_flit(32'h2, delay, clear_done);
    wait_cycles(12);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    freeze_done = gha_tb.u_dbg.now();
    wait_cycles(4);
    check_window($sformatf("clear, flit %0d cycles into the write", delay), from, clear_done, freeze_done);
    reached_clear[int'(response_cycle(from)-clear_done)] = 1;
  endtask

  task automatic freeze_sweep(int delay);
    longint from;
    longint clear_done;
    longint freeze_done;
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    clear_done = gha_tb.u_dbg.now();
    wait_cycles(12);
    from = gha_tb.u_dbg.now();
    control_with_flit(32'h1, delay, freeze_done);
    wait_cycles(12);
    check_window($sformatf("freeze, flit %0d cycles into the write", delay), from, clear_done, freeze_done);
    reached_freeze[int'(response_cycle(from)-freeze_done)] = 1;
  endtask

  // A hot line with a clear and a freeze `gap` cycles apart in its middle.
  // CHAIN_APPEND and HANDOFF must count exactly the trace's events of their
  // window. Returns whether a window one cycle later would have given other
  // counts, which shows that an event fell at its edge.
  task automatic chain_window(line_t line, int start, int gap, output bit telling);
    dbg_entry_t entries[$];
    logic [31:0] status;
    logic [31:0] appends;
    logic [31:0] handoffs;
    longint first;
    longint clear_done;
    longint freeze_done;
    int expected[2];
    int later[2];
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(EVT_CHAIN_APPEND) | (32'(EVT_HANDOFF) << 8));
    wait_cycles(8);
    gha_tb.u_dbg.start_trace(0, 0, 4'b0000, 0);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    wait_cycles(4);
    for (int r = 0; r < cfg.n_req; r++) void'(caches[r].store(line));
    wait_cycles(start);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    clear_done = gha_tb.u_dbg.now();
    wait_cycles(gap);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    freeze_done = gha_tb.u_dbg.now();
    for (int r = 0; r < cfg.n_req; r++) wait_line(r, line);
    wait_cycles(20);
    gha_tb.u_dbg.stop_trace();
    gha_tb.u_dbg.wait_trace_done(200, status);
    gha_tb.u_dbg.read_trace(entries, status);
    gha_tb.u_apb.read(reg_evc_lo(COUNTER_APPEND), appends);
    gha_tb.u_apb.read(reg_evc_lo(COUNTER_HANDOFF), handoffs);
    expected = '{0, 0};
    later = '{0, 0};
    foreach (entries[i]) begin
      for (int e = 0; e < 2; e++) begin
        if (!entries[i].bits[106+e]) continue;
        expected[e] += counted(entries[i].when, ADD_DELAY, clear_done, freeze_done);
        later[e] += counted(entries[i].when, ADD_DELAY + 1, clear_done, freeze_done);
      end
    end
    if (entries.size() == 0 || entries[0].when > clear_done || entries[entries.size()-1].when < freeze_done) begin
      tb_error($sformatf("hot line: the trace does not cover the window %0d to %0d", clear_done, freeze_done));
    end
    expect_equal($sformatf("hot line, clear in %0d, freeze in %0d: CHAIN_APPEND", clear_done, freeze_done), appends,
                 expected[0]);
    expect_equal($sformatf("hot line, clear in %0d, freeze in %0d: HANDOFF", clear_done, freeze_done), handoffs,
                 expected[1]);
    telling = expected[0] != later[0] || expected[1] != later[1];
  endtask

  task automatic run();
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_RESP), EVT_SNP_RESP);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_ERROR), EVT_ERROR);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_CYCLE), EVT_CYCLE);
    for (int delay = 0; delay < 8; delay++) clear_sweep(delay);
    for (int delay = 0; delay < 8; delay++) freeze_sweep(delay);

    // the chain events over hot lines, the clear and freeze moved a cycle at a time
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_APPEND), EVT_CHAIN_APPEND);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_HANDOFF), EVT_HANDOFF);
    begin
      int telling_runs;
      telling_runs = 0;
      for (int start = 0; start < 12; start++) begin
        bit telling;
        chain_window(42'h4D_0000 + line_t'(start), start, 40 + start, telling);
        telling_runs += telling;
      end
      if (telling_runs == 0) tb_error("no hot line put a chain event at the edge of its window");
      else note($sformatf("%0d of 12 hot lines had a chain event at the edge of the window", telling_runs));
    end

    // the sweep must have put the flit in the cycle of the write, before
    // it and after it, and its error event on both sides
    for (int k = -2; k <= 1; k++) begin
      if (!reached_clear.exists(k)) tb_error($sformatf("no flit %0d cycles from the clear's completion", k));
      if (!reached_freeze.exists(k)) tb_error($sformatf("no flit %0d cycles from the freeze's completion", k));
    end
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
    finish_test();
  endtask
endmodule
