// Building, stepping and finishing the models, and the tasks tests call

  event tick;
  bit traffic_on;
  bit tb_done;
  int reset_hold = 8;
  longint max_cycles = 3000000;

  // domain pins of the last cycle, and the cycle from reset in which dom_req last rose
  logic [MAX_REQ-1:0] dom_ack_last;
  logic [MAX_REQ-1:0] dom_req_last;
  longint dom_req_rise[MAX_REQ];
  // cycles from each requester's last DomainExit on the port to the fall of
  // dom_ack, and the cycle of that fall
  longint exit_walk_cycles[MAX_REQ];
  longint dom_ack_fall[MAX_REQ];
  longint dom_ack_rise[MAX_REQ];

  function automatic void env_build(int n_req, int set_w);
    set_defaults(n_req, set_w);
    mesh = new();
    port_check = new();
    for (int r = 0; r < MAX_REQ; r++) caches[r] = new(r);
    cycle = 0;
    error_count = 0;
    traffic_on = 0;
    keep_done_log = 0;
    stash_model_reset();
    domain_reset();
    if ($value$plusargs("trace_line=%h", trace_line)) trace_enable = 1;
  endfunction

  // Everything outside the memory contents is lost at a reset, so the
  // image falls back to memory afterwards.
  function automatic void env_reset();
    mesh.reset();
    port_check.reset();
    for (int r = 0; r < MAX_REQ; r++) caches[r].reset();
    clear_models_state();
    atomic_log.delete();
    atomic_poisoned_lines.delete();
    atomic_owner_data_lines.delete();
    stash_model_reset();
    last_progress = cycle;
    domain_reset();
  endfunction

  function automatic void domain_reset();
    dom_ack_last = '0;
    dom_req_last = '0;
    for (int r = 0; r < MAX_REQ; r++) begin
      dom_req_rise[r] = -1;
      exit_walk_cycles[r] = -1;
      dom_ack_fall[r] = -1;
      dom_ack_rise[r] = -1;
    end
  endfunction

  // At the fall of dom_ack the home must hold nothing of the requester:
  // no request but the DomainExit, and no snoop waiting for its answer.
  function automatic void exit_port_check(int r);
    foreach (port_check.live[key]) begin
      if (key / 256 == r && port_check.live[key].op != `GHA_REQ_DOMAIN_EXIT) begin
        tb_error($sformatf("dom_ack of requester %0d fell while its txn %0d (opcode %0d, line %h) is live", r, key % 256,
                           port_check.live[key].op, port_check.live[key].line));
      end
    end
    foreach (port_check.snoop_wait[skey]) begin
      if (skey % 16 == r) begin
        tb_error($sformatf("dom_ack of requester %0d fell while a snoop of tracker %0d to it is unanswered", r, skey / 16));
      end
    end
  endfunction

  // Entry within 4 cycles of a rising dom_req, and a fall only at the end of an exit.
  // A dom_req that rose during the sweep counts as rising in the first cycle
  // after it, and only if it is still high then.
  function automatic void domain_step();
    longint now;
    longint sweep;
    now = cycle - mesh.released;
    sweep = longint'(cfg.sweep_cycles);
    for (int r = 0; r < cfg.n_req; r++) begin
      bit ack;
      bit req;
      longint deadline;
      ack = (dom_ack_pins[r] === 1'b1);
      req = (dom_req_pins[r] === 1'b1);
      if (req && !dom_req_last[r] && !ack) dom_req_rise[r] = now;
      if (!req && now < sweep) dom_req_rise[r] = -1;
      if (ack && !dom_ack_last[r]) begin
        if (!req) tb_error($sformatf("dom_ack of requester %0d rose while its dom_req is low", r));
        if (now < sweep) tb_error($sformatf("dom_ack of requester %0d rose in cycle %0d of the reset sweep", r, now));
        mesh.exit_on_port[r] = -1;
        dom_req_rise[r] = -1;
        dom_ack_rise[r] = cycle;
      end
      deadline = ((dom_req_rise[r] > sweep) ? dom_req_rise[r] : sweep) + 4;
      if (!ack && dom_req_rise[r] >= 0 && now > deadline) begin
        if (dom_req_rise[r] < sweep) begin
          tb_error($sformatf("dom_ack of requester %0d not high 4 cycles after the sweep ended (dom_req high since cycle %0d)",
                             r, dom_req_rise[r]));
        end else begin
          tb_error($sformatf("dom_ack of requester %0d not high 4 cycles after dom_req rose in cycle %0d", r,
                             dom_req_rise[r]));
        end
        dom_req_rise[r] = -1;
      end
      if (!ack && dom_ack_last[r]) begin
        dom_ack_fall[r] = cycle;
        if (mesh.exit_on_port[r] < 0) begin
          tb_error($sformatf("dom_ack of requester %0d fell with no DomainExit sent", r));
        end else begin
          exit_walk_cycles[r] = cycle - mesh.exit_on_port[r];
          note($sformatf("dom_ack of requester %0d fell %0d cycles after its DomainExit", r, exit_walk_cycles[r]));
        end
        exit_port_check(r);
      end
      dom_ack_last[r] = ack;
      dom_req_last[r] = req;
    end
  endfunction

  function automatic bit caches_idle();
    for (int r = 0; r < cfg.n_req; r++) if (!caches[r].idle()) return 0;
    return 1;
  endfunction

  function automatic bit all_idle();
    return caches_idle() && mesh.idle();
  endfunction

  function automatic void dump_state();
    $display("pending requests at cycle %0d:", cycle);
    for (int r = 0; r < cfg.n_req; r++) caches[r].dump();
  endfunction

  // One cycle of the models, after the ports were sampled.
  function automatic void env_step();
    domain_step();
    mesh.deliver();
    for (int r = 0; r < cfg.n_req; r++) begin
      caches[r].step();
      caches[r].exit_step();
      if (traffic_on) caches[r].random_step();
    end
    mesh.collect();
    if (caches_idle()) last_progress = cycle;
    if (cycle - last_progress > longint'(cfg.watchdog)) begin
      tb_error($sformatf("watchdog: no request completed for %0d cycles", cfg.watchdog));
      dump_state();
      last_progress = cycle;
      tb_done = 1;
    end
  endfunction

  // Tasks for the tests

  task automatic wait_cycles(int count);
    repeat (count) @(tick);
  endtask

  task automatic wait_idle(int limit = 200000);
    int waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      @(tick);
      waited++;
    end
    if (!all_idle()) begin
      tb_error($sformatf("traffic did not drain within %0d cycles", limit));
      dump_state();
    end
  endtask

  // Hold reset for a number of cycles; the models restart empty.
  task automatic apply_reset(int cycles);
    reset_hold = cycles;
    while (reset_hold > 0) @(tick);
  endtask

  // Wait until the sweep is over and every requester holds its request credits.
  task automatic wait_ready(int limit = 20000);
    int waited;
    bit ready;
    waited = 0;
    do begin
      @(tick);
      waited++;
      ready = mesh.home_ready;
      for (int r = 0; r < cfg.n_req; r++) begin
        if (cfg.online_mask[r] && mesh.req_credits[r] != `GHA_REQ_CREDITS) ready = 0;
      end
    end while (!ready && waited < limit);
    if (!ready) tb_error($sformatf("home gave no request credits within %0d cycles of reset", limit));
    else note($sformatf("home ready after %0d cycles", waited));
  endtask

  // Issue a request, retrying each cycle until the cache takes it.
  task automatic do_load(int cache, line_t line);
    while (!caches[cache].load(line)) @(tick);
  endtask

  task automatic do_store(int cache, line_t line);
    while (!caches[cache].store(line)) @(tick);
  endtask

  task automatic do_evict(int cache, line_t line);
    while (!caches[cache].evict(line, 1)) @(tick);
  endtask

  task automatic do_write_unique(int cache, line_t line, bit full);
    while (!caches[cache].write_unique(line, full)) @(tick);
  endtask

  task automatic do_clean(int cache, line_t line, bit invalidate);
    while (!caches[cache].clean(line, invalidate)) @(tick);
  endtask

  task automatic wait_line(int cache, line_t line, int limit = 20000);
    int waited;
    waited = 0;
    while (caches[cache].line_busy(line) && waited < limit) begin
      @(tick);
      waited++;
    end
    if (caches[cache].line_busy(line)) begin
      tb_error($sformatf("cache %0d: request on line %h did not finish within %0d cycles", cache, line, limit));
      dump_state();
    end
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1;
    wait_cycles(cycles);
    traffic_on = 0;
    wait_idle();
  endtask

  // Every cache writes back its dirty lines, then memory must equal the image.
  task automatic final_flush();
    bit done;
    int waited;
    waited = 0;
    do begin
      done = 1;
      for (int r = 0; r < cfg.n_req; r++) if (!caches[r].flush_step()) done = 0;
      @(tick);
      waited++;
    end while (!done && waited < 200000);
    wait_idle();
  endtask

  // Wait until the home has written memory for everything the caches sent.
  task automatic wait_memory_quiet(int quiet_cycles = 300);
    int quiet_for;
    int waited;
    quiet_for = 0;
    waited = 0;
    while (quiet_for < quiet_cycles && waited < 100000) begin
      @(tick);
      waited++;
      if (axi_outstanding == 0 && port_check.live.num() == 0) quiet_for++;
      else quiet_for = 0;
    end
  endtask

  function automatic void compare_memory();
    int compared;
    compared = 0;
    foreach (image[line]) begin
      if (unchecked.exists(line)) continue;
      compared++;
      if (mem_read_line(line) !== image[line]) begin
        tb_error($sformatf("final memory of line %h differs from the image\n  expected %h\n  seen     %h",
                           line, image[line], mem_read_line(line)));
      end
    end
    note($sformatf("final memory compare: %0d lines", compared));
  endfunction

  function automatic void figure(string name, real value, string unit, bit pass);
    $display("FIGURE %s=%0.2f %s %s", name, value, unit, pass ? "PASS" : "FAIL");
    if (!pass) tb_error($sformatf("figure %s misses its target", name));
  endfunction

  // For read-only measurement runs, where a flush adds nothing.
  task automatic finish_test_no_flush();
    wait_idle();
    wait_memory_quiet();
    port_check.final_check();
    tb_done = 1;
  endtask

  // A figure without a target, reported beside the ones that have one.
  function automatic void figure_info(string name, real value, string unit);
    $display("FIGURE %s=%0.2f %s", name, value, unit);
  endfunction

  task automatic finish_test();
    wait_idle();
    final_flush();
    wait_memory_quiet();
    compare_memory();
    port_check.final_check();
    tb_done = 1;
  endtask

  // Domain exit and entry

  task automatic start_exit(int cache, int keep_pct = 50, bit early = 0);
    caches[cache].start_exit(keep_pct, early);
  endtask

  // Wait until the requester is offline. A refused or hung exit ends the
  // test, because the requester is left without request credits.
  task automatic wait_exit(int cache);
    while (caches[cache].phase == PHASE_FLUSH || caches[cache].phase == PHASE_EXIT_SENT) begin
      if (cycle - caches[cache].exit_start > longint'(exit_limit)) break;
      @(tick);
    end
    if (caches[cache].phase != PHASE_OFFLINE) begin
      tb_error($sformatf("requester %0d did not leave the domain", cache));
      dump_state();
      $display("TEST FAILED: stopped at an exit that did not complete");
      $finish;
    end
  endtask

  task automatic exit_domain(int cache, int keep_pct = 50, bit early = 0);
    start_exit(cache, keep_pct, early);
    wait_exit(cache);
  endtask

  // Enter again and wait for dom_ack and the request credits.
  // The entry credits are the first GHA_REQ_CREDITS pulses after entering, one a cycle. They are
  // counted from the credit log rather than read from the balance, because a requester that goes
  // online with dom_ack may spend the first ones before the last arrives.
  task automatic enter_domain(int cache, int limit = 100);
    int waited;
    longint start;
    longint first;
    longint last;
    int seen;
    caches[cache].enter();
    start = cycle;
    waited = 0;
    while ((caches[cache].phase != PHASE_ONLINE || credit_pulses(cache, start) < `GHA_REQ_CREDITS) && waited < limit) begin
      @(tick);
      waited++;
    end
    if (caches[cache].phase != PHASE_ONLINE || credit_pulses(cache, start) < `GHA_REQ_CREDITS) begin
      tb_error($sformatf("requester %0d: no dom_ack and %0d credits within %0d cycles of entering", cache,
                         `GHA_REQ_CREDITS, limit));
      return;
    end
    seen = 0;
    first = -1;
    last = -1;
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].when <= start || mesh.req_credit_log[i].flit.src != cache) continue;
      if (seen == `GHA_REQ_CREDITS) break;
      if (seen == 0) first = mesh.req_credit_log[i].when;
      else if (mesh.req_credit_log[i].when != last + 1) begin
        tb_error($sformatf("requester %0d: entry credit %0d in cycle %0d, not one cycle after the last (%0d)", cache,
                           seen + 1, mesh.req_credit_log[i].when, last));
      end
      last = mesh.req_credit_log[i].when;
      seen++;
    end
    if (first < dom_ack_rise[cache]) begin
      tb_error($sformatf("requester %0d: first entry credit in cycle %0d, before dom_ack rose", cache, first));
    end
  endtask

  // Checks for directed tests

  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen != expected) tb_error($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  function automatic void expect_state(int cache, line_t line, logic [2:0] expected);
    if (caches[cache].get_state(line) != expected) begin
      tb_error($sformatf("cache %0d line %h: expected state %s, seen %s", cache, line, state_name(expected),
                         state_name(caches[cache].get_state(line))));
    end
  endfunction

  function automatic void clear_logs();
    snoop_log.delete();
    axi_reads.delete();
    axi_writes.delete();
  endfunction

  // snoops of a line in the log, -1 matches any opcode, target or ack flag
  function automatic int snoops_seen(line_t line, int opcode = -1, int tgt = -1, int ack_to_req = -1);
    int count;
    count = 0;
    foreach (snoop_log[i]) begin
      if (snoop_log[i].line != line) continue;
      if (opcode >= 0 && snoop_log[i].opcode != opcode) continue;
      if (tgt >= 0 && snoop_log[i].tgt != tgt) continue;
      if (ack_to_req >= 0 && snoop_log[i].ack_to_req != ack_to_req) continue;
      count++;
    end
    return count;
  endfunction

  // a wildcard broadcast: `requests` SnpCleanInv of the line, with acks to home, to every requester
  function automatic void check_broadcast(string what, line_t line, int requests = 1);
    for (int r = 0; r < cfg.n_req; r++) begin
      expect_equal($sformatf("%s: SnpCleanInv to requester %0d", what, r), snoops_seen(line, `GHA_SNP_CLEAN_INV, r, 0),
                   requests);
    end
  endfunction

  function automatic int reads_of(line_t line);
    return axi_reads.exists(line) ? axi_reads[line] : 0;
  endfunction

  function automatic int writes_of(line_t line);
    return axi_writes.exists(line) ? axi_writes[line] : 0;
  endfunction

  function automatic done_record_t last_done(int cache, line_t line);
    done_record_t none;
    for (int i = done_log.size() - 1; i >= 0; i--) begin
      if (done_log[i].cache == cache && done_log[i].line == line) return done_log[i];
    end
    tb_error($sformatf("cache %0d finished no request on line %h", cache, line));
    none = '{default: 0};
    return none;
  endfunction

  // One request, waited for to the end.
  task automatic read_line(int cache, line_t line);
    do_load(cache, line);
    wait_line(cache, line);
  endtask

  task automatic write_line(int cache, line_t line);
    do_store(cache, line);
    wait_line(cache, line);
  endtask

  task automatic evict_line(int cache, line_t line);
    do_evict(cache, line);
    wait_line(cache, line);
  endtask

  // the line of the same set as `line`, `index` apart (the specification's example)
  function automatic line_t same_set_line(line_t line, int index);
    line_t delta;
    delta = line_t'(index);
    return line ^ (delta << cfg.set_w) ^ delta;
  endfunction

  // Fixed latencies, no backpressure: for the directed tests.
  function automatic void quiet_mesh(int latency);
    cfg.lat_min = latency;
    cfg.lat_max = latency;
    cfg.snp_delay_min = 1;
    cfg.snp_delay_max = 1;
    cfg.home_in_stall_pct = 0;
    cfg.crd_stall_pct = 0;
    keep_done_log = 1;
  endfunction

  // Held trackers

  // shared tracker pool: above the reserved trackers and the four recall ones
  function automatic int first_shared_htid();
    return cfg.n_req + 4;
  endfunction

  // Wait until every request handed to the mesh has left the home's request buffer.
  task automatic wait_requests_taken(int limit = 5000);
    int waited;
    bit taken;
    waited = 0;
    do begin
      @(tick);
      waited++;
      taken = 1;
      for (int r = 0; r < cfg.n_req; r++) begin
        if (caches[r].out_req.size() > 0 || mesh.to_home[CLS_REQ][r].size() > 0) taken = 0;
        if (cfg.online_mask[r] && mesh.req_credits[r] != `GHA_REQ_CREDITS) taken = 0;
      end
    end while (!taken && waited < limit);
    if (!taken) tb_error($sformatf("requests still in the home's request buffer after %0d cycles", limit));
  endtask

  // Fill the shared tracker pool, then the reserved tracker of every
  // requester in `reserved`, with WriteUniqueFull requests whose B response
  // is held. Writes have no in-flight limit of their own, so nothing but the
  // trackers holds back later requests, which wait in the request buffer
  // until a held write is let go.
  task automatic hold_trackers(int trackers, line_t base, logic [MAX_REQ-1:0] reserved);
    int shared;
    mem_write_hold = 1;
    cfg.miss_queue = trackers;
    cfg.capacity = 2 * trackers;
    shared = trackers - first_shared_htid();
    for (int i = 0; i < shared; i++) do_write_unique(i % cfg.n_req, base + i, 1);
    wait_requests_taken();
    for (int r = 0; r < cfg.n_req; r++) if (reserved[r]) do_write_unique(r, base + shared + r, 1);
    wait_requests_taken();
  endtask

  // Let memory answer one held write of a shared-pool tracker. Returns its ID, or -1.
  function automatic int release_shared_write();
    foreach (mem_writes_open[id]) begin
      if (id >= first_shared_htid() && !mem_write_allow.exists(id)) begin
        mem_write_allow[id] = 1;
        return id;
      end
    end
    return -1;
  endfunction

  // Wait for the next request credit pulse after `after`, and return its
  // requester, or -1 when none came within `limit` cycles.
  task automatic next_credit_pulse(longint after, int limit, output int source, output longint when);
    int waited;
    waited = 0;
    source = -1;
    when = -1;
    while (waited < limit) begin
      foreach (mesh.req_credit_log[i]) begin
        if (mesh.req_credit_log[i].when > after) begin
          source = int'(mesh.req_credit_log[i].flit.src);
          when = mesh.req_credit_log[i].when;
          return;
        end
      end
      @(tick);
      waited++;
    end
  endtask

  // request credit pulses of one requester (-1 for any) after a cycle
  function automatic int credit_pulses(int source, longint after);
    int count;
    count = 0;
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].when > after && (source < 0 || mesh.req_credit_log[i].flit.src == source)) count++;
    end
    return count;
  endfunction

  // cycle a request of `cache` for `line` arrived at the home, -1 when it has not
  function automatic longint arrival_of(int cache, line_t line);
    int key;
    if (!caches[cache].pending.exists(line)) return -1;
    key = port_check.key_of(cache, int'(caches[cache].pending[line].txn));
    if (!port_check.live.exists(key)) return -1;
    return port_check.live[key].arrival;
  endfunction
