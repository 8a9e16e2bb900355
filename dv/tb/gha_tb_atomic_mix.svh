// Atomic mixes on hot lines, and the order of recalls against runs

// AW handshakes of the home, which the memory model only counts
longint aw_when[$];
line_t aw_line[$];

always @(posedge gha_tb.clk) begin
  if (gha_tb.rst_n === 1'b1 && gha_tb.m_axi_awvalid === 1'b1 && gha_tb.m_axi_awready === 1'b1) begin
    aw_when.push_back(cycle);
    aw_line.push_back(gha_tb.m_axi_awaddr[`GHA_ADDR_W-1:`GHA_OFFSET_W]);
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

// A snoop belongs to an atomic when it carries the atomic's tracker while
// that atomic is in flight. Every other snoop of a line that only atomics use
// comes from a recall.
function automatic bit snoop_of_atomic(snoop_record_t s);
  foreach (atomic_log[i]) begin
    if (atomic_log[i].line == s.line && atomic_log[i].htid == s.htid && atomic_log[i].arrival <= s.when
        && s.when <= atomic_log[i].completed) return 1;
  end
  for (int r = 0; r < cfg.n_req; r++) begin
    foreach (caches[r].atomics[txn]) begin
      atomic_t a;
      a = caches[r].atomics[txn];
      if (a.line == s.line && a.got_dbid && a.completed < 0 && a.htid == s.htid && a.arrival >= 0 && a.arrival <= s.when) begin
        return 1;
      end
    end
  end
  return 0;
endfunction

// The run's memory write can reach AXI a few cycles before the last
// completion, which may wait in the egress queue.
localparam int AW_LEAD = 8;

// Every recall snoop of a line used only by atomics must sit between runs.
// The completion before it is followed by a memory write before the snoop,
// and the completion after it by a memory read after the snoop, so no two
// members that passed the line have the snoop between them. Returns the
// recall snoops sent while an atomic of the line was waiting.
function automatic int check_recall_order(line_t line, longint from, string what);
  int met;
  bit dumped;
  met = 0;
  dumped = 0;
  foreach (snoop_log[k]) begin
    longint earlier;
    longint later;
    bit written;
    bit read;
    bit waiting;
    if (snoop_log[k].line != line || snoop_log[k].when < from || snoop_of_atomic(snoop_log[k])) continue;
    earlier = -1;
    waiting = 0;
    later = -1;
    foreach (atomic_log[i]) begin
      if (atomic_log[i].line != line || atomic_log[i].malformed || atomic_log[i].completed < from) continue;
      if (atomic_log[i].arrival <= snoop_log[k].when && atomic_log[i].completed > snoop_log[k].when) waiting = 1;
      if (atomic_log[i].completed <= snoop_log[k].when) begin
        if (atomic_log[i].completed > earlier) earlier = atomic_log[i].completed;
      end else if (later < 0 || atomic_log[i].completed < later) begin
        later = atomic_log[i].completed;
      end
    end
    if (waiting) met++;
    if (earlier < 0 || later < 0) continue;
    written = 0;
    foreach (aw_when[i]) if (aw_line[i] == line && aw_when[i] > earlier - AW_LEAD && aw_when[i] < snoop_log[k].when) written = 1;
    read = 0;
    foreach (ar_log[i]) if (ar_log[i].line == line && ar_log[i].when > snoop_log[k].when && ar_log[i].when < later) read = 1;
    if (!written || !read) begin
      tb_error($sformatf("%s: recall snoop (opcode %0d, tracker %0d, to %0d) of line %h in cycle %0d between atomic completions in cycles %0d and %0d, memory write before it %0d, memory read after it %0d",
                         what, snoop_log[k].opcode, snoop_log[k].htid, snoop_log[k].tgt, line, snoop_log[k].when,
                         earlier, later, written, read));
      if (!dumped) dump_line_events(line, earlier - 200, later);
      dumped = 1;
    end
  end
  return met;
endfunction

// memory accesses, snoops and atomic completions of a line in a window, for a failure report
function automatic void dump_line_events(line_t line, longint from, longint to);
  $display("events of line %h from cycle %0d to %0d:", line, from, to);
  foreach (ar_log[i]) if (ar_log[i].line == line && ar_log[i].when >= from && ar_log[i].when <= to) $display("  %0d AR id %0d", ar_log[i].when, ar_log[i].id);
  foreach (aw_when[i]) if (aw_line[i] == line && aw_when[i] >= from && aw_when[i] <= to) $display("  %0d AW", aw_when[i]);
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
