// One requester leaves the domain under traffic on the lines it holds,
// enters again and goes on, three times a run
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  int leaving;
  line_t prep[8];
  // states the leaving cache held as its exits started
  bit held_state[8];

  function automatic int other(int index);
    return (leaving + 1 + index % (cfg.n_req - 1)) % cfg.n_req;
  endfunction

  // Lines outside the random pool, so that the leaving cache holds each
  // state when its exit starts: M (0), O (1, 2), S with another owner (3)
  // and S among sharers (4).
  task automatic prepare(int round);
    caches[leaving].paused = 1;
    for (int i = 0; i < 8; i++) prep[i] = 42'h20_0000 + round * 64 + i * 4;
    write_line(leaving, prep[0]);
    write_line(leaving, prep[1]);
    read_line(other(0), prep[1]);
    write_line(leaving, prep[2]);
    read_line(other(1), prep[2]);
    write_line(other(2), prep[3]);
    read_line(leaving, prep[3]);
    read_line(other(3), prep[4]);
    read_line(other(4), prep[4]);
    read_line(leaving, prep[4]);
    write_line(other(5), prep[5]);
    caches[leaving].paused = 0;
  endtask

  task automatic check_register(string what, logic [11:0] offset, int expected);
    logic [31:0] value;
    gha_tb.u_apb.read(offset, value);
    expect_equal($sformatf("%s bit of requester %0d", what, leaving), value[leaving], expected);
  endtask

  task automatic exit_round(int round, bit early);
    int held[8];
    prepare(round);
    for (int s = 0; s < 8; s++) held[s] = 0;
    foreach (caches[leaving].state[line]) begin
      held[caches[leaving].state[line]]++;
      held_state[caches[leaving].state[line]] = 1;
    end
    note($sformatf("round %0d: requester %0d leaves holding S %0d E %0d O %0d M %0d, early %0d", round, leaving,
                   held[`GHA_ST_S], held[`GHA_ST_E], held[`GHA_ST_O], held[`GHA_ST_M], early));

    // a forward to the leaving cache is in flight as its flush starts
    void'(caches[leaving].load(prep[5]));
    start_exit(leaving, 50, early);

    // the others go for its lines at once, so that its write-backs cross their forwards
    fork
      do_load(other(6), prep[0]);
      do_store(other(7), prep[1]);
      do_load(other(8), prep[2]);
      do_store(other(9), prep[3]);
      do_store(other(10), prep[4]);
    join

    // DOM_EXIT is set while the walk runs
    while (mesh.exit_on_port[leaving] < 0
           && (caches[leaving].phase == PHASE_FLUSH || caches[leaving].phase == PHASE_EXIT_SENT)) begin
      wait_cycles(1);
    end
    if (caches[leaving].phase == PHASE_EXIT_SENT && !caches[leaving].exit_comp) begin
      logic [31:0] value;
      gha_tb.u_apb.read(REG_DOM_EXIT, value);
      if (dom_ack_pins[leaving] === 1'b1) expect_equal("DOM_EXIT during the exit", value[leaving], 1);
    end
    wait_exit(leaving);
    expect_equal("requester offline", caches[leaving].phase, PHASE_OFFLINE);
    check_register("DOM_EXIT", REG_DOM_EXIT, 0);
    check_register("DOM_ONLINE", REG_DOM_ONLINE, 0);

    // the others use its old lines while it is away
    wait_cycles(1500);
    for (int i = 0; i < 5; i++) read_line(other(i), prep[i]);
    enter_domain(leaving);
    check_register("DOM_ONLINE", REG_DOM_ONLINE, 1);
    wait_cycles(1500);
  endtask

  task automatic run();
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 3;
    cfg.pct_clean = 3;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 10;
    gha_tb.u_axi.read_latency = 30;
    leaving = $urandom % cfg.n_req;
    wait_ready();

    traffic_on = 1;
    wait_cycles(2000);
    exit_round(0, 0);
    exit_round(1, 1);
    exit_round(2, chance(50));
    traffic_on = 0;
    wait_idle();
    expect_equal("exits completed", caches[leaving].exit_count, 3);
    expect_equal("S held as an exit started", held_state[`GHA_ST_S], 1);
    expect_equal("O held as an exit started", held_state[`GHA_ST_O], 1);
    expect_equal("M held as an exit started", held_state[`GHA_ST_M], 1);
    note($sformatf("requester %0d answered %0d snoops from its buffers", leaving, caches[leaving].buffer_answers));
    finish_test();
  endtask
endmodule
