// Atomic tasks for the tests and the reference execution of atomics

  task automatic do_atomic(int cache, logic [3:0] op, line_t line, logic [5:0] offset, logic [2:0] atop,
                           logic [2:0] size, atomic_value_t value, atomic_value_t swap_value = '0);
    while (!caches[cache].send_atomic(op, line, offset, atop, size, value, swap_value)) @(tick);
  endtask

  task automatic wait_atomics(int cache, int limit = 20000);
    int waited;
    waited = 0;
    while (caches[cache].atomics.num() > 0 && waited < limit) begin
      @(tick);
      waited++;
    end
    if (caches[cache].atomics.num() > 0) begin
      tb_error($sformatf("cache %0d: atomics not finished within %0d cycles", cache, limit));
      dump_state();
    end
  endtask

  // one atomic, waited for to the end
  task automatic atomic_line(int cache, logic [3:0] op, line_t line, logic [5:0] offset, logic [2:0] atop,
                             logic [2:0] size, atomic_value_t value, atomic_value_t swap_value = '0);
    do_atomic(cache, op, line, offset, atop, size, value, swap_value);
    wait_atomics(cache);
  endtask

  // the last atomic of a cache on a line that the home completed
  function automatic atomic_t last_atomic(int cache, line_t line);
    atomic_t none;
    for (int i = atomic_log.size() - 1; i >= 0; i--) begin
      if (atomic_log[i].cache == cache && atomic_log[i].line == line) return atomic_log[i];
    end
    tb_error($sformatf("cache %0d completed no atomic on line %h", cache, line));
    none = '{default: '0};
    none.completed = -1;
    return none;
  endfunction

  // first AR or snoop of a line from a cycle on, -1 when none
  function automatic longint first_home_action(line_t line, longint from);
    longint first;
    first = -1;
    foreach (ar_log[i]) begin
      if (ar_log[i].line == line && ar_log[i].when >= from && (first < 0 || ar_log[i].when < first)) first = ar_log[i].when;
    end
    foreach (snoop_log[i]) begin
      if (snoop_log[i].line == line && snoop_log[i].when >= from && (first < 0 || snoop_log[i].when < first)) begin
        first = snoop_log[i].when;
      end
    end
    return first;
  endfunction

  // Reference execution of one atomic. Members of a run execute in the
  // line's arrival order, so an atomic whose completion is still held
  // executes here as soon as a later member of its line completes.
  function automatic void atomic_execute(int cache, int txn);
    atomic_t a;
    int bytes;
    line_data_t old_line;
    atomic_value_t new_value;
    bit read_failed;
    a = caches[cache].atomics[txn];
    if (a.executed) return;
    a.executed = 1;
    a.executed_at = cycle;
    bytes = atomic_bytes(a.size);
    if (global_state.exists(a.line)) begin
      string states;
      states = "";
      for (int r = 0; r < cfg.n_req; r++) states = {states, state_name(global_state[a.line][r*3+:3])};
      tb_error($sformatf("%s of cache %0d (txn %0d, line %h) completes while caches hold the line: %s",
                         atomic_name(a.op, a.atop), cache, txn, a.line, states));
    end
    read_failed = mem_read_err.exists(a.line) && !atomic_owner_data_lines.exists(a.line);
    a.line_bad = read_failed || atomic_poisoned_lines.exists(a.line);
    a.expected_err = (a.line_bad || a.poisoned) ? `GHA_ERR_DATA : `GHA_ERR_OK;
    if (read_failed) unchecked[a.line] = 1'b1;
    a.unknown = a.line_bad || unchecked.exists(a.line);
    if (!a.unknown) begin
      old_line = image_get(a.line);
      a.old_value = line_field(old_line, int'(a.offset), bytes);
      if (!a.poisoned) begin
        new_value = atomic_result(a.op, a.atop, a.size, a.offset, a.old_value, a.operand);
        image_store(a.line, line_insert(old_line, int'(a.offset), bytes, new_value));
        a.applied = 1;
      end
    end
    caches[cache].atomics[txn] = a;
  endfunction

  // completion of an atomic as it leaves the home
  function automatic void atomic_home_out(flit_t f);
    int txn;
    int key;
    atomic_t a;
    bit is_data;
    bit completion;
    beat_t expected_beat;
    string what;
    txn = int'(f.txn);
    if (f.tgt >= cfg.n_req || !caches[f.tgt].atomics.exists(txn)) return;
    is_data = (f.cls == CLS_DAT);
    completion = is_data || (f.cls == CLS_RSP && f.opcode == {1'b0, `GHA_RSP_COMP});
    if (!completion) return;
    a = caches[f.tgt].atomics[txn];
    what = $sformatf("%s of cache %0d (txn %0d, line %h, offset %0d, size %0d)", atomic_name(a.op, a.atop), f.tgt, txn,
                     a.line, a.offset, a.size);
    if (a.completed >= 0) begin
      tb_error($sformatf("%s: second completion (class %0d opcode %0d beat %0d)", what, f.cls, f.opcode, f.beat));
      return;
    end

    // message and fields
    if (a.malformed) begin
      a.expected_err = `GHA_ERR_PROTOCOL;
      if (is_data) tb_error($sformatf("malformed %s answered with CompData", what));
    end else begin
      if (is_data && !atomic_returns_data(a.op)) tb_error($sformatf("%s answered with CompData", what));
      if (!is_data && atomic_returns_data(a.op)) tb_error($sformatf("%s answered with Comp, not CompData", what));
      if (!a.got_dbid) tb_error($sformatf("%s completed before its DBIDResp reached the requester", what));
      if (is_data && f.beat != a.offset[5]) tb_error($sformatf("%s: CompData on beat %0d", what, f.beat));
    end
    if (f.state != `GHA_ST_I) tb_error($sformatf("%s: completion state %s, expected I", what, state_name(f.state)));
    if (f.ack_cnt != 0) tb_error($sformatf("%s: completion ack_cnt %0d", what, f.ack_cnt));
    if (!is_data && f.fwd) tb_error($sformatf("%s: Comp with fwd set", what));

    // earlier members of the run first
    if (!a.malformed) begin
      key = port_check.key_of(f.tgt, txn);
      if (port_check.line_queue.exists(a.line)) begin
        for (int i = 0; i < port_check.line_queue[a.line].size(); i++) begin
          int other;
          other = port_check.line_queue[a.line][i];
          if (other == key) break;
          if (port_check.live[other].atomic && caches[other / 256].atomics.exists(other % 256)) begin
            atomic_execute(other / 256, other % 256);
          end
        end
      end
      atomic_execute(f.tgt, txn);
      a = caches[f.tgt].atomics[txn];
      if (is_data && !a.unknown) begin
        expected_beat = atomic_return_beat(a.size, a.offset, a.old_value);
        if (f.data !== expected_beat) begin
          tb_error($sformatf("%s: CompData differs from the reference\n  expected %h\n  seen     %h", what,
                             expected_beat, f.data));
        end
      end
      if (a.unknown && is_data) a.old_value = beat_field(f.data, int'(a.offset[4:0]), atomic_bytes(a.size));

      // a poisoned line poisons the returned beat, a poisoned operand does not
      if (is_data && f.poison !== a.line_bad) begin
        tb_error($sformatf("%s: CompData poison %b, expected %b", what, f.poison, a.line_bad));
      end
    end
    if (f.err != a.expected_err) tb_error($sformatf("%s: err %0d, expected %0d", what, f.err, a.expected_err));
    a.completed = cycle;
    a.err = f.err;
    a.log_index = atomic_log.size();
    atomic_log.push_back(a);
    caches[f.tgt].atomics[txn] = a;
    stat_atomics++;
  endfunction

  // Send an atomic and wait until it is on the request port, so that the
  // next one of the line arrives behind it.
  task automatic do_atomic_arrived(int cache, logic [3:0] op, line_t line, logic [5:0] offset, logic [2:0] atop,
                                   logic [2:0] size, atomic_value_t value, atomic_value_t swap_value = '0);
    int txn;
    int waited;
    do_atomic(cache, op, line, offset, atop, size, value, swap_value);
    txn = (caches[cache].next_txn + 255) % 256;
    waited = 0;
    while (caches[cache].atomics.exists(txn) && caches[cache].atomics[txn].arrival < 0 && waited < 1000) begin
      @(tick);
      waited++;
    end
    if (waited >= 1000) tb_error($sformatf("cache %0d: atomic txn %0d not on the request port", cache, txn));
  endtask
