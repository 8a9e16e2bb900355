// Atomic mixes on hot lines, and the order of recalls against runs

// Memory writes of the home with their B, which the memory model only counts
typedef struct {
  line_t line;
  logic [`GHA_HTID_W-1:0] id;
  longint address;
  longint response;
} write_record_t;

write_record_t write_log[$];

always @(posedge gha_tb.clk) begin
  if (gha_tb.rst_n === 1'b1 && gha_tb.m_axi_bvalid === 1'b1 && gha_tb.m_axi_bready === 1'b1) begin
    for (int i = write_log.size() - 1; i >= 0; i--) begin
      if (write_log[i].id == gha_tb.m_axi_bid && write_log[i].response < 0) begin
        write_log[i].response = cycle;
        break;
      end
    end
  end
  if (gha_tb.rst_n === 1'b1 && gha_tb.m_axi_awvalid === 1'b1 && gha_tb.m_axi_awready === 1'b1) begin
    write_log.push_back('{line: gha_tb.m_axi_awaddr[`GHA_ADDR_W-1:`GHA_OFFSET_W], id: gha_tb.m_axi_awid,
                          address: cycle, response: -1});
  end
end

// Byte 0 to 7 of a hot line is a counter that only AtomicLoad ADD 1 touches.
// The other fields take every kind of atomic.
localparam logic [5:0] COUNTER_OFFSET = 6'h0;

function automatic bit is_counter(atomic_t a);
  return a.op == `GHA_REQ_ATOMIC_LOAD && a.atop == `GHA_ATOP_ADD && a.size == `GHA_ATSIZE_8
      && a.offset == COUNTER_OFFSET && beat_field(a.operand, 0, 8) == 1;
endfunction

// counter values as the home returned them, taken from the data port
atomic_value_t counter_seen[line_t][$];

always @(posedge gha_tb.clk) begin
  if (gha_tb.rst_n === 1'b1 && gha_tb.m_dat_valid === 1'b1 && gha_tb.m_dat_opcode == `GHA_DAT_COMP_DATA
      && int'(gha_tb.m_dat_tgt) < cfg.n_req && caches[gha_tb.m_dat_tgt].atomics.exists(int'(gha_tb.m_dat_txn_id))) begin
    atomic_t a;
    a = caches[gha_tb.m_dat_tgt].atomics[int'(gha_tb.m_dat_txn_id)];
    if (is_counter(a) && gha_tb.m_dat_beat == 1'b0 && gha_tb.m_dat_poison !== 1'b1 && gha_tb.m_dat_err == `GHA_ERR_OK) begin
      counter_seen[a.line].push_back(atomic_value_t'(gha_tb.m_dat_data[63:0]));
    end
  end
end

// One atomic on a hot line: the counter at counter_pct, otherwise any kind,
// size and position, past the counter when there is one. Half the compares
// carry the value the image holds now, so they hit unless another request
// gets there first.
function automatic bit send_mixed_atomic(int cache, line_t line, int counter_pct);
  logic [3:0] op;
  logic [2:0] atop;
  logic [2:0] size;
  logic [5:0] offset;
  atomic_value_t value;
  int bytes;
  if (chance(counter_pct)) begin
    return caches[cache].send_atomic(`GHA_REQ_ATOMIC_LOAD, line, COUNTER_OFFSET, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1, 0);
  end
  op = `GHA_REQ_ATOMIC_STORE + 4'($urandom % 4);
  atop = (op == `GHA_REQ_ATOMIC_STORE || op == `GHA_REQ_ATOMIC_LOAD) ? 3'($urandom % 8) : 3'h0;
  size = 3'($urandom % ((op == `GHA_REQ_ATOMIC_COMPARE) ? 5 : 4));
  bytes = atomic_bytes(size);
  do offset = 6'(($urandom % (64 / bytes)) * bytes); while (counter_pct > 0 && offset < 8);
  value = caches[cache].random_atomic_value(size);
  if (op == `GHA_REQ_ATOMIC_COMPARE && chance(50) && !unchecked.exists(line)) begin
    value = line_field(image_get(line), int'(offset), bytes);
  end
  return caches[cache].send_atomic(op, line, offset, atop, size, value, caches[cache].random_atomic_value(size));
endfunction

// the cache model's own rule for a random atomic: the line in I or S, no
// buffer of it, and no request of it but a read
function automatic bit atomic_allowed(int cache, line_t line);
  logic [2:0] current;
  current = caches[cache].get_state(line);
  if (caches[cache].phase != PHASE_ONLINE || caches[cache].buffers.exists(line)) return 0;
  if (current != `GHA_ST_I && current != `GHA_ST_S) return 0;
  if (caches[cache].pending.exists(line)
      && !(caches[cache].pending[line].op inside {`GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_UPGRADE})) return 0;
  return caches[cache].pending.num() + caches[cache].atomics.num() < cfg.miss_queue;
endfunction

// compares of the log that hit and that missed
function automatic void compare_outcomes(output int hits, output int misses);
  hits = 0;
  misses = 0;
  foreach (atomic_log[i]) begin
    atomic_t a;
    a = atomic_log[i];
    if (a.op != `GHA_REQ_ATOMIC_COMPARE || a.malformed || a.unknown || a.poisoned) continue;
    if (a.old_value == beat_field(a.operand, int'(a.offset[4:0]), atomic_bytes(a.size))) hits++;
    else misses++;
  end
endfunction

function automatic int atomics_of(int cache, line_t line);
  int count;
  count = 0;
  foreach (caches[cache].atomics[txn]) if (caches[cache].atomics[txn].line == line) count++;
  return count;
endfunction

// The counter values returned must be a gapless sequence, each value
// exactly once, whatever order the completions left in.
function automatic void check_counter(line_t line, string what);
  atomic_value_t seen[$];
  int applied;
  if (counter_seen.exists(line)) seen = counter_seen[line];
  applied = 0;
  foreach (atomic_log[i]) if (atomic_log[i].line == line && is_counter(atomic_log[i]) && atomic_log[i].applied) applied++;
  expect_equal($sformatf("%s: counter values returned on line %h", what, line), seen.size(), applied);
  seen.sort();
  for (int i = 1; i < seen.size(); i++) begin
    if (seen[i] != seen[i-1] + 1) begin
      tb_error($sformatf("%s: counter of line %h returned %0d after %0d, not one more", what, line, seen[i], seen[i-1]));
      return;
    end
  end
  note($sformatf("%s: %0d counter values returned on line %h, gapless", what, seen.size(), line));
endfunction

// Tracker allocations of the home, new requests and recalls, each numbered.
// A tracker number comes back for a later transaction, so a snoop is matched
// to the allocation that was live when it left, never to the number alone.
typedef struct {
  longint when;
  longint serial;
  bit recall;
  bit walk;
  line_t line;
} allocation_t;

allocation_t allocations[int][$];
longint allocation_count;

always @(posedge gha_tb.clk) begin
  if (gha_tb.rst_n !== 1'b1) begin
    allocations.delete();
  end else begin
    if (gha_tb.u_dut.u_trk.new_alloc === 1'b1) begin
      allocation_count++;
      allocations[int'(gha_tb.u_dut.u_trk.new_trk)].push_back('{when: cycle, serial: allocation_count, recall: 0,
                                                                   walk: 0, line: '0});
    end
    if (gha_tb.u_dut.u_trk.rc_alloc === 1'b1) begin
      allocation_count++;
      allocations[int'(gha_tb.u_dut.u_trk.rc_trk)].push_back('{when: cycle, serial: allocation_count, recall: 1,
                                                                  walk: gha_tb.u_dut.u_trk.rc_walk,
                                                                  line: gha_tb.u_dut.u_trk.rc_line});
    end
  end
end

// The allocation of a tracker that was live in a cycle, serial -1 when none.
// A tracker is free again only once every snoop it sent has been answered,
// so the last allocation up to that cycle is the one.
function automatic allocation_t allocation_at(int trk, longint when);
  allocation_t found;
  found = '{when: -1, serial: -1, recall: 0, walk: 0, line: '0};
  if (!allocations.exists(trk)) return found;
  for (int i = 0; i < allocations[trk].size(); i++) begin
    if (allocations[trk][i].when > when) break;
    found = allocations[trk][i];
  end
  return found;
endfunction

// An atomic holds its tracker at least until its completion leaves.
function automatic longint atomic_serial(atomic_t a);
  if (!a.got_dbid) return -1;
  return allocation_at(int'(a.htid), (a.completed >= 0) ? a.completed : longint'(cycle)).serial;
endfunction

// A snoop belongs to an atomic of its line when it left under that atomic's
// allocation of the tracker. A recall on the same tracker number, before or
// after, is another allocation. Every other snoop of a line that only atomics
// use comes from a recall.
function automatic bit snoop_of_atomic(snoop_record_t s);
  longint serial;
  serial = allocation_at(int'(s.htid), s.when).serial;
  if (serial < 0) return 0;
  foreach (atomic_log[i]) begin
    if (atomic_log[i].line == s.line && atomic_log[i].htid == s.htid && atomic_serial(atomic_log[i]) == serial) return 1;
  end
  for (int r = 0; r < cfg.n_req; r++) begin
    foreach (caches[r].atomics[txn]) begin
      atomic_t a;
      a = caches[r].atomics[txn];
      if (a.line == s.line && a.got_dbid && a.completed < 0 && a.htid == s.htid && atomic_serial(a) == serial) return 1;
    end
  end
  return 0;
endfunction

// A recall of a line that only atomics use is ordered between two runs. The
// atomic ahead of it ends its run and sends its completion before the recall
// starts, and the recall's snoops wait for the B of that run's memory write.
// Completions of a run leave in any order and its write may leave before
// them, so the atomic ahead is the one that arrived last among those that
// completed before the snoop. Every later atomic belongs to a run that reads
// memory after the snoop. Returns the recall snoops sent while an atomic of
// the line was waiting.
function automatic int check_recall_order(line_t line, longint from, string what);
  int met;
  int judged;
  int closed;
  int reopened;
  bit dumped;
  met = 0;
  judged = 0;
  closed = 0;
  reopened = 0;
  dumped = 0;

  // a failed memory read ends a run without a write
  if (mem_read_err.exists(line)) begin
    tb_error($sformatf("%s: recall order of line %h cannot be judged, its memory reads fail", what, line));
    return 0;
  end

  foreach (snoop_log[k]) begin
    longint when;
    longint ahead_arrival;
    longint ahead_done;
    longint read_before;
    longint read_after;
    int write;
    bit waiting;
    bit behind;
    bit bad;
    when = snoop_log[k].when;
    if (snoop_log[k].line != line || when < from || snoop_of_atomic(snoop_log[k])) continue;
    judged++;

    // the atomic ahead of the recall
    ahead_arrival = -1;
    ahead_done = -1;
    waiting = 0;
    foreach (atomic_log[i]) begin
      if (atomic_log[i].line != line || atomic_log[i].malformed) continue;
      if (atomic_log[i].arrival <= when && atomic_log[i].completed > when) waiting = 1;
      if (atomic_log[i].completed < when && atomic_log[i].arrival > ahead_arrival) begin
        ahead_arrival = atomic_log[i].arrival;
        ahead_done = atomic_log[i].completed;
      end
    end
    if (waiting) met++;

    // memory accesses around the snoop
    read_before = -1;
    read_after = -1;
    foreach (ar_log[i]) begin
      if (ar_log[i].line != line) continue;
      if (ar_log[i].when < when && ar_log[i].when > read_before) read_before = ar_log[i].when;
      if (ar_log[i].when > when && (read_after < 0 || ar_log[i].when < read_after)) read_after = ar_log[i].when;
    end
    write = -1;
    foreach (write_log[i]) if (write_log[i].line == line && write_log[i].address < when) write = i;

    // run ahead closed by its write
    bad = 0;
    if (ahead_done >= from) closed++;
    if (ahead_done >= from && (write < 0 || write_log[write].address < read_before || write_log[write].response < 0
                               || write_log[write].response >= when)) begin
      tb_error($sformatf("%s: recall snoop (opcode %0d, tracker %0d, to %0d) of line %h in cycle %0d, behind the atomic that arrived in cycle %0d and completed in cycle %0d, without the B of that run's memory write before it (last AR before it in cycle %0d, last AW in cycle %0d, its B in cycle %0d)",
                         what, snoop_log[k].opcode, snoop_log[k].htid, snoop_log[k].tgt, line, when, ahead_arrival,
                         ahead_done, read_before, (write < 0) ? -1 : write_log[write].address,
                         (write < 0) ? -1 : write_log[write].response));
      bad = 1;
    end

    // runs behind it start from memory
    behind = 0;
    foreach (atomic_log[i]) begin
      if (atomic_log[i].line != line || atomic_log[i].malformed || atomic_log[i].arrival <= ahead_arrival) continue;
      behind = 1;
      if (read_after < 0 || read_after >= atomic_log[i].completed) begin
        tb_error($sformatf("%s: %s of cache %0d (arrived in cycle %0d, completed in cycle %0d) is behind the recall snoop (opcode %0d, tracker %0d, to %0d) of line %h in cycle %0d, but no memory read of the line lies between the snoop and its completion (first AR after the snoop in cycle %0d)",
                           what, atomic_name(atomic_log[i].op, atomic_log[i].atop), atomic_log[i].cache,
                           atomic_log[i].arrival, atomic_log[i].completed, snoop_log[k].opcode, snoop_log[k].htid,
                           snoop_log[k].tgt, line, when, read_after));
        bad = 1;
        break;
      end
    end
    if (behind) reopened++;

    if (bad && !dumped) begin
      dump_line_events(line, ((ahead_done >= 0) ? ahead_done : when) - 200, when + 600);
      dumped = 1;
    end
  end
  note($sformatf("%s: %0d recall snoops of line %h, %0d behind a run of this round, %0d ahead of another run",
                 what, judged, line, closed, reopened));
  return met;
endfunction

// memory accesses, snoops and atomic completions of a line in a window, for a failure report
function automatic void dump_line_events(line_t line, longint from, longint to);
  $display("events of line %h from cycle %0d to %0d:", line, from, to);
  foreach (ar_log[i]) if (ar_log[i].line == line && ar_log[i].when >= from && ar_log[i].when <= to) $display("  %0d AR id %0d", ar_log[i].when, ar_log[i].id);
  foreach (write_log[i]) begin
    if (write_log[i].line == line && write_log[i].address >= from && write_log[i].address <= to) begin
      $display("  %0d AW id %0d, B in cycle %0d", write_log[i].address, write_log[i].id, write_log[i].response);
    end
  end
  foreach (snoop_log[k]) begin
    if (snoop_log[k].line == line && snoop_log[k].when >= from && snoop_log[k].when <= to) begin
      $display("  %0d snoop opcode %0d tracker %0d to %0d%s", snoop_log[k].when, snoop_log[k].opcode, snoop_log[k].htid,
               snoop_log[k].tgt, snoop_of_atomic(snoop_log[k]) ? " (atomic)" : "");
    end
  end
  foreach (atomic_log[i]) begin
    if (atomic_log[i].line == line && atomic_log[i].completed >= from && atomic_log[i].arrival <= to) begin
      $display("  %0d..%0d %s of cache %0d tracker %0d offset %0d old %0h", atomic_log[i].arrival, atomic_log[i].completed,
               atomic_name(atomic_log[i].op, atomic_log[i].atop), atomic_log[i].cache, atomic_log[i].htid,
               atomic_log[i].offset, atomic_log[i].old_value);
    end
  end
endfunction

// Corrupts the way of line with a double-bit error and exits leaving once with
// no traffic, so the walk shows which line of the set it rebuilds from the way.
task automatic rebuild_wildcard_line(int reader, int leaving, line_t line, line_t other,
                                     output line_t rebuilt);
  int set;
  int way;
  logic [31:0] value;
  bit found[line_t];
  set = set_of(line);

  // corrupt the way of a line with a double-bit error
  read_line(reader, line);
  way = gha_tb.u_inclusion.way_of(line);
  if (way < 0) tb_error($sformatf("line %h not found in set %0d", line, set));
  sf_wildcard_sets[set] = 1'b1;
  gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, 1));
  read_line(2, other);
  gha_tb.u_apb.read(REG_SF_INJECT, value);
  expect_equal("injection applied", value[0], 0);

  // The flipped tag bit decides which line the walk rebuilds.
  clear_logs();
  exit_domain(leaving, 0);
  foreach (snoop_log[k]) begin
    if (snoop_log[k].tgt == leaving && set_of(snoop_log[k].line) == set) found[snoop_log[k].line] = 1;
  end
  expect_equal("lines of the set recalled by the quiet walk", found.num(), 1);
  rebuilt = line;
  foreach (found[l]) rebuilt = l;
  note($sformatf("walk rebuilds line %h from the wildcard way of set %0d", rebuilt, set));
endtask
