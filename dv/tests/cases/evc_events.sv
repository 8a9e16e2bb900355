// Event counters against the port log, bounds on the internal events, and the high-water marks
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int COUNTERS = 16;

  longint window_from;
  longint window_to;
  longint counts[24];

  function automatic bit port_event(int event_number);
    return event_number inside {EVT_REQ_ACCEPT, [EVT_SNP_SENT:EVT_COMP_STALE]};
  endfunction

  // events of the port log in samples [from, to)
  function automatic longint port_count(int event_number, longint from, longint to);
    longint total;
    total = 0;
    for (longint t = from; t < to && t < dbg_samples.size(); t++) total += dbg_samples[t].events[event_number];
    return total;
  endfunction

  // reads in flight from the AR and R handshakes, and its highest level in [from, to)
  function automatic int read_level_max(longint from, longint to);
    int level;
    int highest;
    level = 0;
    highest = 0;
    for (longint t = 0; t < to && t < dbg_samples.size(); t++) begin
      logic [63:0] ar;
      logic [63:0] r;
      ar = dbg_samples[t].group[`GHA_PRB_AXI_AR];
      r = dbg_samples[t].group[`GHA_PRB_AXI_R];
      if (ar[0]) level++;
      if (r[0] && r[60]) level--;
      if (t >= from && level > highest) highest = level;
    end
    return highest;
  endfunction

  task automatic counter_value(int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    gha_tb.u_apb.read(reg_evc_lo(index), low);
    gha_tb.u_apb.read(reg_evc_hi(index), high);
    value = {high[15:0], low};
  endtask

  // Select events first..first+15, clear with nothing in flight, and open the window
  task automatic open_window(int first);
    for (int n = 0; n < COUNTERS; n++) gha_tb.u_apb.write(reg_evc_sel(n), 32'(first + n));
    wait_idle();
    wait_memory_quiet(50);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    window_from = gha_tb.u_dbg.now() + 1;
  endtask

  // Drain, freeze, and read every counter
  task automatic close_window(int first);
    wait_idle();
    wait_memory_quiet(50);
    wait_cycles(20);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    window_to = gha_tb.u_dbg.now() + 1;
    wait_cycles(10);
    for (int n = 0; n < COUNTERS; n++) counter_value(n, counts[first + n]);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
  endtask

  task automatic check_port_events(int first);
    for (int e = first; e < first + COUNTERS && e < 24; e++) begin
      if (!port_event(e)) continue;
      expect_equal($sformatf("event %0d against the port log", e), counts[e], port_count(e, window_from, window_to));
    end
  endtask

  function automatic void expect_at_most(string what, longint seen, longint limit);
    if (seen > limit) tb_error($sformatf("%s: %0d, expected at most %0d", what, seen, limit));
  endfunction

  function automatic void expect_at_least(string what, longint seen, longint limit);
    if (seen < limit) tb_error($sformatf("%s: %0d, expected at least %0d", what, seen, limit));
  endfunction

  task automatic directed_traffic(line_t base);
    // miss, hit with a forward, an upgrade-like store, a WriteBack crossing a forward
    read_line(0, base);
    read_line(1, base);
    write_line(2, base);
    write_line(0, base + 1);
    do_load(1, base + 1);
    wait_cycles(1);
    do_evict(0, base + 1);
    wait_idle();
    do_write_unique(3 % cfg.n_req, base + 2, 0);
    do_clean(1, base, 1);
    wait_idle();
  endtask

  task automatic run();
    longint elapsed;
    logic [31:0] value;
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    int set;
    line_t line;
    quiet_mesh(4);
    cfg.line_pool = 64;
    cfg.capacity = 16;
    cfg.traffic_pct = 20;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.out_credits = 3;
    wait_ready();

    // events 0 to 15 over directed and random traffic
    open_window(0);
    directed_traffic(42'h7_7000);
    run_traffic(3000);
    close_window(0);
    check_port_events(0);
    elapsed = window_to - window_from;
    if (counts[EVT_CYCLE] < elapsed - 2 || counts[EVT_CYCLE] > elapsed + 2) begin
      tb_error($sformatf("CYCLE counted %0d over a window of %0d cycles", counts[EVT_CYCLE], elapsed));
    end
    expect_at_least("OP_ISSUE against REQ_ACCEPT", counts[EVT_OP_ISSUE], counts[EVT_REQ_ACCEPT]);
    expect_at_most("SF_HIT plus SF_MISS against OP_ISSUE", counts[EVT_SF_HIT] + counts[EVT_SF_MISS], counts[EVT_OP_ISSUE]);
    expect_at_least("SF_HIT", counts[EVT_SF_HIT], 1);
    expect_at_least("SF_MISS", counts[EVT_SF_MISS], 1);
    expect_at_most("SF_VICTIM against SF_MISS", counts[EVT_SF_VICTIM], counts[EVT_SF_MISS]);
    expect_at_most("CHAIN_APPEND against REQ_ACCEPT", counts[EVT_CHAIN_APPEND], counts[EVT_REQ_ACCEPT]);
    expect_at_most("HANDOFF against OP_ISSUE", counts[EVT_HANDOFF], counts[EVT_OP_ISSUE]);
    expect_at_most("RECALL against OP_ISSUE", counts[EVT_RECALL], counts[EVT_OP_ISSUE]);
    expect_at_least("FWD", counts[EVT_FWD], 1);
    for (int e = 0; e < COUNTERS; e++) note($sformatf("event %0d counted %0d", e, counts[e]));

    // reads in flight mark against the AXI port log
    gha_tb.u_apb.read(REG_HWM_RD, value);
    expect_equal("HWM_RD against the AR and R handshakes", value, read_level_max(0, gha_tb.u_dbg.now()));
    gha_tb.u_apb.read(REG_HWM_TRK, value);
    expect_at_least("HWM_TRK", value, 1);
    gha_tb.u_apb.read(REG_HWM_EGRQ, value);
    expect_at_least("HWM_EGRQ", value, 1);

    // a victim recall: one set filled beyond its ways
    open_window(0);
    line = 42'h11_0100;
    for (int i = 0; i <= reg_ways(); i++) read_line(i % cfg.n_req, same_set_line(line, i));
    close_window(0);
    check_port_events(0);
    expect_at_least("SF_VICTIM with a full set", counts[EVT_SF_VICTIM], 1);
    expect_at_least("RECALL with a full set", counts[EVT_RECALL], 1);

    // events 8 to 23: one error of each kind the ports can show, a single-
    // and a double-bit error, and a full shared tracker pool
    gha_tb.u_apb.read(REG_ERR_COUNT, errors_before);
    open_window(8);
    directed_traffic(42'h7_8000);
    begin
      flit_t f;
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = `GHA_RSP_SNP_RESP;
      f.src = 4'd1;
      f.htid = 7'(first_shared_htid() + 1);
      mesh.rogue[CLS_RSP].push_back(f);
      wait_cycles(30);
    end
    line = 42'h21_0300;
    set = set_of(line);
    read_line(0, line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, gha_tb.u_inclusion.way_of(line), 0));
    evict_line(0, line);
    read_line(0, line);
    wait_cycles(30);
    sf_wildcard_sets.delete(set);
    line = 42'h22_0400;
    set = set_of(line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    read_line(1, same_set_line(line, 1));
    read_line(2, line);
    wait_cycles(30);
    hold_trackers(cfg.n_req > 4 ? 128 : 32, 42'h9_0000, '0);
    // a read meanwhile finds the pool full and takes its reserved tracker
    read_line(1, 42'h7_8100);
    wait_cycles(200);
    mem_write_hold = 0;
    close_window(8);
    gha_tb.u_apb.read(REG_ERR_COUNT, errors_after);
    check_port_events(8);
    expect_equal("ECC_CORRECTED for one single-bit error", counts[EVT_ECC_CORRECTED], 1);
    expect_at_least("ECC_UNCORRECTABLE for one double-bit error", counts[EVT_ECC_UNCORRECTABLE], 1);
    expect_at_most("ERROR against ERR_COUNT", counts[EVT_ERROR], errors_after - errors_before);
    expect_at_most("TRK_FULL against the window", counts[EVT_TRK_FULL], window_to - window_from);
    expect_at_most("BANK_BLOCK against the window", counts[EVT_BANK_BLOCK], window_to - window_from);
    for (int e = 8; e < 24; e++) note($sformatf("event %0d counted %0d", e, counts[e]));
    gha_tb.u_apb.read(REG_HWM_TRK, value);
    expect_at_least("HWM_TRK with the shared pool held", value, (cfg.n_req > 4 ? 128 : 32) - cfg.n_req - 4);
    expect_at_most("HWM_TRK", value, cfg.n_req > 4 ? 128 : 32);
    // the wildcard broadcast sends a snoop to every requester with three snoop credits
    gha_tb.u_apb.read(REG_HWM_SNPQ, value);
    expect_at_least("HWM_SNPQ after a broadcast beyond the snoop credits", value, 1);

    // EVC_SEL values 24 to 31 count nothing
    for (int n = 0; n < 8; n++) gha_tb.u_apb.write(reg_evc_sel(n), 32'(24 + n));
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    run_traffic(500);
    for (int n = 0; n < 8; n++) begin
      longint count;
      counter_value(n, count);
      expect_equal($sformatf("EVC_SEL %0d", 24 + n), count, 0);
    end

    // mark clear: every mark back to 0 with nothing in flight, then following the level again
    wait_idle();
    wait_memory_quiet(50);
    gha_tb.u_apb.write(REG_HWM_CTRL, 32'h1);
    for (int i = 0; i < 4; i++) begin
      logic [11:0] mark;
      mark = REG_HWM_TRK + 12'(4 * i);
      gha_tb.u_apb.read(mark, value);
      expect_equal($sformatf("mark %h after clear", mark), value, 0);
    end
    window_from = gha_tb.u_dbg.now();
    read_line(1, 42'h7_9000);
    wait_memory_quiet(50);
    gha_tb.u_apb.read(REG_HWM_RD, value);
    expect_equal("HWM_RD after clear and one read", value, read_level_max(window_from, gha_tb.u_dbg.now()));
    gha_tb.u_apb.read(REG_HWM_TRK, value);
    expect_at_least("HWM_TRK after clear and one read", value, 1);

    // counter clear while frozen
    gha_tb.u_apb.write(reg_evc_sel(0), EVT_CYCLE);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h3);
    for (int n = 0; n < COUNTERS; n++) begin
      longint count;
      counter_value(n, count);
      expect_equal($sformatf("counter %0d cleared while frozen", n), count, 0);
    end
    gha_tb.u_apb.read(REG_EVC_CTRL, value);
    expect_equal("EVC_CTRL after a frozen clear", value, 1);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
