// Every port event counts from the cycle of a CLEAR to the cycle before a FREEZE, in every counter, under traffic
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int COUNTERS = 16;
  localparam int PAIRS = 128;
  localparam int NO_EVENT = 30;

  // Every event with a port view, and one that never occurs. Pair p gives
  // counter n the event at n + p, so each event visits every counter.
  localparam int EVENTS[COUNTERS] = '{
      EVT_CYCLE,
      EVT_REQ_ACCEPT,
      EVT_SNP_SENT,
      EVT_SNP_RESP,
      EVT_FWD,
      EVT_AXI_AR,
      EVT_AXI_R_BEAT,
      EVT_AXI_AW,
      EVT_AXI_B,
      EVT_RSP_SENT,
      EVT_DAT_SENT,
      EVT_COMP_STALE,
      EVT_STASH_SNP,
      EVT_STASH_PULL,
      EVT_STASH_DECLINE,
      NO_EVENT
  };

  int mismatches[COUNTERS];
  // mismatches that equal the flits of the window one cycle later
  int one_late[COUNTERS];
  int checked[COUNTERS];
  // windows with a flit of the event in the cycle of the clear or of the freeze
  int at_clear[COUNTERS];
  int at_freeze[COUNTERS];
  longint total[COUNTERS];

  function automatic int event_at(int index, longint when);
    if (EVENTS[index] == NO_EVENT) return 0;
    return int'(dbg_samples[when].events[EVENTS[index]]);
  endfunction

  // events of the port log in cycles from..to - 1
  function automatic longint port_count(int index, longint from, longint to);
    longint count;
    count = 0;
    for (longint t = from; t < to; t++) count += event_at(index, t);
    return count;
  endfunction

  task automatic read_value(int counter, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    gha_tb.u_apb.read(reg_evc_lo(counter), low);
    gha_tb.u_apb.read(reg_evc_hi(counter), high);
    value = {high[15:0], low};
  endtask

  task automatic window(int pair, int gap);
    longint clear_done;
    longint freeze_done;
    longint value;
    longint expected;
    int index;
    for (int n = 0; n < COUNTERS; n++) gha_tb.u_apb.write(reg_evc_sel(n), 32'(EVENTS[(n + pair) % COUNTERS]));
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    clear_done = gha_tb.u_dbg.now();
    wait_cycles(gap);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    freeze_done = gha_tb.u_dbg.now();
    wait_cycles(2);
    for (int n = 0; n < COUNTERS; n++) begin
      index = (n + pair) % COUNTERS;
      read_value(n, value);
      expected = port_count(index, clear_done, freeze_done);
      checked[index]++;
      total[index] += expected;
      at_clear[index] += event_at(index, clear_done);
      at_freeze[index] += event_at(index, freeze_done);
      if (value != expected) begin
        mismatches[index]++;
        if (value == port_count(index, clear_done + 1, freeze_done + 1)) one_late[index]++;
        if (mismatches[index] == 1) tb_error($sformatf(
                 "pair %0d, counter %0d, event %0d: clear in cycle %0d, freeze in %0d, counted %0d, port log %0d (flits %0d in the clear's cycle, %0d in the freeze's, %0d in the cycle after the freeze)",
                 pair, n, EVENTS[index], clear_done, freeze_done, value, expected, event_at(index, clear_done),
                 event_at(index, freeze_done), event_at(index, freeze_done + 1)));
        else note($sformatf("pair %0d, counter %0d, event %0d: counted %0d, port log %0d", pair, n, EVENTS[index], value,
                            expected));
      end
    end
  endtask

  task automatic run();
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_stash = 20;
    cfg.home_in_stall_pct = 20;
    cfg.crd_stall_pct = 20;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 20;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);

    traffic_on = 1;
    wait_cycles(1000);
    for (int pair = 0; pair < PAIRS; pair++) window(pair, rand_range(4, 160));
    traffic_on = 0;
    wait_idle();

    // The run must have put flits at both edges, or it could not tell a window one cycle off
    for (int index = 0; index < COUNTERS; index++) begin
      note($sformatf("event %0d: %0d windows, %0d events, %0d with one in the clear's cycle, %0d in the freeze's, %0d mismatches (%0d one cycle late)",
                     EVENTS[index], checked[index], total[index], at_clear[index], at_freeze[index],
                     mismatches[index], one_late[index]));
      if (mismatches[index] > 0) begin
        tb_error($sformatf("event %0d: %0d of %0d windows miscounted, %0d of them as the window one cycle later",
                           EVENTS[index], mismatches[index], checked[index], one_late[index]));
      end
      if (EVENTS[index] inside {EVT_CYCLE, EVT_REQ_ACCEPT, EVT_SNP_SENT, EVT_SNP_RESP, EVT_FWD, EVT_AXI_AR, EVT_AXI_R_BEAT,
                                EVT_AXI_AW, EVT_AXI_B, EVT_RSP_SENT, EVT_DAT_SENT}) begin
        if (at_clear[index] == 0 || at_freeze[index] == 0) begin
          tb_error($sformatf("event %0d never fell in the cycle of a clear and of a freeze", EVENTS[index]));
        end
      end
    end
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
