// What-if overrides: way disable patterns, forced broadcasts, and the credit throttle changed under traffic
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int THROTTLED = 1;

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_apb.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
  endtask

  // Fill a set under a disable mask: every new line must land in an enabled way
  task automatic fill_under_mask(line_t base, logic [15:0] mask, int lines);
    int way;
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'(mask));
    for (int i = 0; i < lines; i++) begin
      line_t line;
      line = same_set_line(base, i);
      read_line(i % cfg.n_req, line);
      way = gha_tb.u_inclusion.way_of(line);
      if (way < 0) tb_error($sformatf("mask %h: line %h not in its set", mask, line));
      else if (mask[way]) tb_error($sformatf("mask %h: new line %h placed in disabled way %0d", mask, line, way));
    end
  endtask

  // The throttle written to `limit` while random traffic runs; afterwards
  // the idle requester holds exactly the limit (4 for larger values or with
  // the throttle off).
  task automatic throttle_step(bit enable, int limit);
    int expected;
    bit settled;
    expected = (!enable || limit > 4) ? 4 : limit;
    settled = 0;
    fork
      run_traffic(1800);
      begin
        wait_cycles(300);
        gha_tb.u_apb.write(REG_WI_THROTTLE, 32'(enable) | (32'(THROTTLED) << 4) | (32'(limit) << 8));
        // once the requester is down to the limit it never holds more
        while (traffic_on || !all_idle()) begin
          @(tick);
          if (mesh.req_credits[THROTTLED] <= expected) settled = 1;
          if (settled && mesh.req_credits[THROTTLED] > expected) begin
            tb_error($sformatf("throttle limit %0d: requester %0d holds %0d credits", limit, THROTTLED,
                               mesh.req_credits[THROTTLED]));
            break;
          end
        end
      end
    join
    wait_cycles(20);
    expect_equal($sformatf("credits held after traffic under throttle %0d limit %0d", enable, limit),
                 mesh.req_credits[THROTTLED], expected);
  endtask

  task automatic run();
    line_t base;
    line_t line;
    int ways;
    int way;
    int first_pulse;
    longint start;
    logic [31:0] value;
    ways = reg_ways();
    quiet_mesh(4);
    cfg.watchdog = 8000;
    wait_ready();

    // disable patterns: alternate ways, the upper half, all but the last
    fill_under_mask(42'h5_1000, 16'h5555 & 16'((1 << ways) - 1), ways / 2);
    fill_under_mask(42'h5_2000, 16'(((1 << ways) - 1) & ~((1 << (ways / 2)) - 1)), ways / 2);
    fill_under_mask(42'h5_3000, 16'((1 << (ways - 1)) - 1), 1);

    // beyond the enabled ways a victim is recalled, and the miss still lands in an enabled way
    clear_logs();
    fill_under_mask(42'h5_4000, 16'((1 << ways) - 1) & ~16'h3, 3);
    if (snoops_seen(same_set_line(42'h5_4000, 0)) + snoops_seen(same_set_line(42'h5_4000, 1)) == 0) begin
      tb_error("third line beyond two enabled ways recalled no victim");
    end

    // lines already in a way stay when it is disabled, and are still found
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);
    base = 42'h5_5000;
    read_line(0, base);
    way = gha_tb.u_inclusion.way_of(base);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'(1 << way));
    clear_logs();
    read_line(1, base);
    expect_equal("line in a disabled way: memory reads", reads_of(base), 0);
    expect_equal("line in a disabled way: forward to its owner", snoops_seen(base, `GHA_SNP_FWD_SHARED, 0), 1);
    expect_equal("line in a disabled way: same way", gha_tb.u_inclusion.way_of(base), way);

    // every way disabled: the mask is ignored for the set
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'((1 << ways) - 1));
    line = 42'h5_6000;
    read_line(2, line);
    if (gha_tb.u_inclusion.way_of(line) < 0) tb_error("all ways disabled: the line got no entry");
    clear_logs();
    read_line(3 % cfg.n_req, line);
    expect_equal("all ways disabled: second read is a hit", reads_of(line), 0);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);

    // forced broadcast: a ReadUnique snoops every online requester but itself
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    line = 42'h5_7000;
    read_line(1, line);
    read_line(2, line);
    clear_logs();
    write_line(0, line);
    for (int r = 1; r < cfg.n_req; r++) begin
      if (r == 1) continue;
      expect_equal($sformatf("forced broadcast: SnpInv with acks to requester %0d", r),
                   snoops_seen(line, `GHA_SNP_INV, r, 1), 1);
    end
    expect_equal("forced broadcast: no snoop to the requester", snoops_seen(line, -1, 0), 0);
    expect_equal("forced broadcast: forward to the owner", snoops_seen(line, `GHA_SNP_FWD_UNIQUE, 1), 1);
    expect_equal("forced broadcast: ack_cnt", last_done(0, line).ack_cnt, cfg.n_req - 2);

    // a WriteUnique excludes nobody, its own requester included
    clear_logs();
    do_write_unique(1, line, 1);
    wait_line(1, line);
    for (int r = 0; r < cfg.n_req; r++) begin
      expect_equal($sformatf("forced broadcast WriteUnique: SnpInv with acks to home to requester %0d", r),
                   snoops_seen(line, `GHA_SNP_INV, r, 0), 1);
    end
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);

    // the same ReadUnique without the override snoops only the holders
    line = 42'h5_8000;
    read_line(1, line);
    read_line(2, line);
    clear_logs();
    write_line(0, line);
    for (int r = 3; r < cfg.n_req; r++) expect_equal($sformatf("no broadcast: requester %0d", r), snoops_seen(line, -1, r), 0);

    // credit throttle of one requester, changed while random traffic runs
    cfg.line_pool = 48;
    cfg.capacity = 12;
    cfg.traffic_pct = 30;
    cfg.lat_min = 2;
    cfg.lat_max = 10;
    throttle_step(1, 2);
    throttle_step(1, 1);
    throttle_step(1, 3);

    // a limit of 0 returns nothing, so the requester spends its credits and
    // stops; raising the limit returns the ones withheld. The cache gets
    // room, so that each read costs one credit and no eviction.
    cfg.capacity = 1000;
    gha_tb.u_apb.write(REG_WI_THROTTLE, 32'h1 | (32'(THROTTLED) << 4));
    for (int i = 0; i < 4 && mesh.req_credits[THROTTLED] > 0; i++) begin
      read_line(THROTTLED, 42'h5_A000 + line_t'(i));
      wait_cycles(20);
    end
    expect_equal("credits held under a limit of 0", mesh.req_credits[THROTTLED], 0);
    cfg.capacity = 12;
    throttle_step(1, 7);
    throttle_step(0, 2);
    expect_reg(REG_WI_THROTTLE, 32'h0000_0200 | (32'(THROTTLED) << 4), "WI_THROTTLE after the runs");

    // a throttled requester that enters the domain gets LIMIT credits
    exit_domain(THROTTLED, 0);
    gha_tb.u_apb.write(REG_WI_THROTTLE, 32'h1 | (32'(THROTTLED) << 4) | (32'h2 << 8));
    start = cycle;
    caches[THROTTLED].enter();
    wait_cycles(60);
    expect_equal("entry credits under a limit of 2", credit_pulses(THROTTLED, start), 2);
    expect_equal("requester online after entry", caches[THROTTLED].phase, PHASE_ONLINE);
    read_line(THROTTLED, 42'h5_9000);
    gha_tb.u_apb.write(REG_WI_THROTTLE, WI_THROTTLE_RESET);
    wait_cycles(20);
    expect_equal("credits after the throttle is lifted", mesh.req_credits[THROTTLED], `GHA_REQ_CREDITS);
    finish_test();
  endtask
endmodule
