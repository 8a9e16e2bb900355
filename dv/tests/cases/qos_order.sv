// Service order of the request buffer by QoS class, age and QOS_AGE promotion
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  typedef struct {
    int cache;
    int qos;
    line_t line;
    longint arrival;
  } queued_t;

  // A pick falls a few cycles before its credit pulse, so an age this
  // close to the limit could go either way and is refused.
  localparam int AGE_MARGIN = 12;

  int trackers;
  line_t next_line;
  queued_t queued[$];

  task automatic queue_request(int cache, int qos);
    mesh.qos_force[cache] = qos;
    do_load(cache, next_line);
    while (arrival_of(cache, next_line) < 0) wait_cycles(1);
    queued.push_back('{cache: cache, qos: qos, line: next_line, arrival: arrival_of(cache, next_line)});
    next_line++;
  endtask

  // The pick of the specification: highest class first, a request that has
  // waited `age_limit` cycles counting as class 3, the oldest within a class.
  function automatic int expected_pick(longint now, int age_limit);
    int best;
    int best_class;
    best = -1;
    best_class = -1;
    foreach (queued[i]) begin
      int class_now;
      longint waited;
      waited = now - queued[i].arrival;
      class_now = queued[i].qos;
      if (age_limit > 0) begin
        if (waited >= age_limit - AGE_MARGIN && waited < age_limit + AGE_MARGIN) begin
          tb_error($sformatf("requester %0d waited %0d cycles at the pick, too close to QOS_AGE %0d to judge",
                             queued[i].cache, waited, age_limit));
        end
        if (waited >= age_limit) class_now = 3;
      end
      if (class_now > best_class || (class_now == best_class && queued[i].arrival < queued[best].arrival)) begin
        best = i;
        best_class = class_now;
      end
    end
    return best;
  endfunction

  // Free shared trackers one at a time, waiting a while after each, and
  // check every request that leaves the buffer against the expected pick.
  // A freed tracker need not be taken at once, so a release that brings
  // no request out is followed by another.
  task automatic drain_in_order(string phase, int age_limit);
    int source;
    longint when;
    longint since;
    int releases;
    since = cycle;
    releases = 0;
    while (queued.size() > 0) begin
      int expected;
      next_credit_pulse(since, 12, source, when);
      if (source < 0) begin
        if (releases == 3 * trackers || release_shared_write() < 0) begin
          tb_error($sformatf("%s: %0d requests still waiting after %0d trackers were freed", phase, queued.size(),
                             releases));
          return;
        end
        releases++;
        continue;
      end
      expected = expected_pick(when, age_limit);
      if (source != queued[expected].cache) begin
        tb_error($sformatf("%s: requester %0d was served, expected requester %0d (class %0d, arrived %0d)", phase,
                           source, queued[expected].cache, queued[expected].qos, queued[expected].arrival));
      end
      note($sformatf("%s: requester %0d served at cycle %0d", phase, source, when));
      foreach (queued[i]) begin
        if (queued[i].cache == source) begin
          queued.delete(i);
          break;
        end
      end
      since = when;
    end
  endtask

  // Nothing leaves the buffer while every tracker is taken.
  task automatic expect_all_waiting(string phase, longint since);
    wait_cycles(16);
    expect_equal({phase, ": requests served with every tracker taken"}, credit_pulses(-1, since), 0);
  endtask

  task automatic run();
    logic [31:0] value;
    longint since;
    trackers = (cfg.n_req > 4) ? 128 : 32;
    quiet_mesh(2);
    gha_tb.u_axi.read_latency = 2;
    gha_tb.u_axi.latency_jitter = 0;
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();
    hold_trackers(trackers, 42'h9_0000, '1);
    mem_read_hold = 1;
    gha_tb.u_apb.read(REG_HWM_TRK, value);
    expect_equal("trackers held", value, trackers - 4);
    next_line = 42'h9_1000;

    // classes alone: every wait is far below the limit
    gha_tb.u_apb.write(REG_QOS_AGE, 255);
    mesh.clear_port_logs();
    since = cycle;
    queue_request(0, 0);
    queue_request(1, 1);
    queue_request(2, 3);
    queue_request(3, 2);
    expect_all_waiting("classes", since);
    drain_in_order("classes", 255);

    // promotion off: a request that waited 300 cycles keeps its class
    gha_tb.u_apb.write(REG_QOS_AGE, 0);
    mesh.clear_port_logs();
    since = cycle;
    queue_request(0, 0);
    wait_cycles(300);
    queue_request(1, 3);
    queue_request(2, 0);
    queue_request(3, 1);
    expect_all_waiting("promotion off", since);
    drain_in_order("promotion off", 0);

    // promotion after QOS_AGE: the old class 0 request goes first, the
    // young ones keep their classes
    gha_tb.u_apb.write(REG_QOS_AGE, 100);
    mesh.clear_port_logs();
    since = cycle;
    queue_request(0, 0);
    wait_cycles(140);
    queue_request(2, 0);
    queue_request(3, 2);
    queue_request(1, 3);
    expect_all_waiting("promotion", since);
    drain_in_order("promotion", 100);

    // within one class the oldest goes first
    mesh.clear_port_logs();
    since = cycle;
    queue_request(3, 1);
    queue_request(1, 1);
    queue_request(0, 1);
    queue_request(2, 1);
    expect_all_waiting("age within a class", since);
    drain_in_order("age within a class", 100);

    for (int r = 0; r < cfg.n_req; r++) mesh.qos_force[r] = -1;
    mem_read_hold = 0;
    mem_write_hold = 0;
    finish_test();
  endtask
endmodule
