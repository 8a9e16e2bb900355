// Stash cases: event counters of the stash events, dropped stashes and the entry left behind

// counters 12 to 15 hold the four stash events
localparam int STASH_COUNTER = 12;

// kinds of stash request
localparam int STASH_ONCE_SHARED = 0;
localparam int STASH_ONCE_UNIQUE = 1;
localparam int STASH_WRITE_FULL = 2;
localparam int STASH_WRITE_PTL = 3;

function automatic string stash_kind_name(int kind);
  case (kind)
    STASH_ONCE_SHARED: return "StashOnceShared";
    STASH_ONCE_UNIQUE: return "StashOnceUnique";
    STASH_WRITE_FULL: return "WriteUniqueFull with a stash";
    default: return "WriteUniquePtl with a stash";
  endcase
endfunction

task automatic read_counter(int counter, output longint value);
  logic [31:0] high;
  logic [31:0] low;
  logic [31:0] again;
  do begin
    gha_tb.u_apb.read(reg_evc_hi(counter), high);
    gha_tb.u_apb.read(reg_evc_lo(counter), low);
    gha_tb.u_apb.read(reg_evc_hi(counter), again);
  end while (again != high);
  value = {high[15:0], low};
endtask

task automatic read_drops(output longint value);
  read_counter(STASH_COUNTER + 3, value);
endtask

// Select the stash events and clear every counter. The port counts start
// again at the same time, so the traffic must be idle.
task automatic stash_counters_start();
  gha_tb.u_apb.write(reg_evc_sel(STASH_COUNTER), EVT_STASH_SNP);
  gha_tb.u_apb.write(reg_evc_sel(STASH_COUNTER + 1), EVT_STASH_PULL);
  gha_tb.u_apb.write(reg_evc_sel(STASH_COUNTER + 2), EVT_STASH_DECLINE);
  gha_tb.u_apb.write(reg_evc_sel(STASH_COUNTER + 3), EVT_STASH_DROP);
  gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
  stash_counts_clear();
endtask

// The event identities of the stash events, once every stash has ended.
// drops_expected and snoops_expected are left out when negative.
task automatic stash_counters_check(string what, longint drops_expected = -1, longint snoops_expected = -1);
  longint snoops;
  longint pulls;
  longint declines;
  longint drops;
  wait_idle();
  wait_cycles(20);
  read_counter(STASH_COUNTER, snoops);
  read_counter(STASH_COUNTER + 1, pulls);
  read_counter(STASH_COUNTER + 2, declines);
  read_counter(STASH_COUNTER + 3, drops);
  note($sformatf("%s: %0d stash requests, STASH_SNP %0d, STASH_PULL %0d, STASH_DECLINE %0d, STASH_DROP %0d", what,
                 stash_requests, snoops, pulls, declines, drops));
  expect_equal({what, ": STASH_SNP against stash snoops on the port"}, snoops, stash_snoops);
  expect_equal({what, ": STASH_PULL against SnpRespPull on the port"}, pulls, stash_pulls);
  expect_equal({what, ": STASH_DECLINE against declines on the port"}, declines, stash_declines);
  expect_equal({what, ": STASH_PULL plus STASH_DECLINE"}, pulls + declines, snoops);
  expect_equal({what, ": STASH_SNP plus STASH_DROP against accepted stash requests"}, snoops + drops, stash_requests);
  if (drops_expected >= 0) expect_equal({what, ": STASH_DROP"}, drops, drops_expected);
  if (snoops_expected >= 0) expect_equal({what, ": STASH_SNP"}, snoops, snoops_expected);
  if (stash_requests == 0) tb_error({what, ": no stash request was accepted"});
endtask

function automatic int stash_snoops_in_log();
  int count;
  count = 0;
  foreach (snoop_log[i]) if (is_stash_snoop(5'(snoop_log[i].opcode))) count++;
  return count;
endfunction

// Send one stash request and wait until the requester is done with it.
task automatic stash_request(int cache, line_t line, int kind, int target, bit stash_valid = 1);
  case (kind)
    STASH_ONCE_SHARED: while (!caches[cache].stash_once(line, 0, 4'(target), stash_valid)) wait_cycles(1);
    STASH_ONCE_UNIQUE: while (!caches[cache].stash_once(line, 1, 4'(target), stash_valid)) wait_cycles(1);
    STASH_WRITE_FULL: while (!caches[cache].write_unique(line, 1, 1, 4'(target))) wait_cycles(1);
    default: while (!caches[cache].write_unique(line, 0, 1, 4'(target))) wait_cycles(1);
  endcase
  wait_line(cache, line);
endtask

// The home's messages to the requester since the port logs were cleared:
// Comp alone for a StashOnce, DBIDResp then Comp for a WriteUnique, and
// the Comp with state I, ack_cnt 0, fwd clear and err OK.
function automatic void expect_own_messages(string name, int cache, int kind);
  logic [4:0] expected[$];
  int seen;
  if (kind == STASH_WRITE_FULL || kind == STASH_WRITE_PTL) expected = '{5'(`GHA_RSP_DBID), 5'(`GHA_RSP_COMP)};
  else expected = '{5'(`GHA_RSP_COMP)};
  seen = 0;
  foreach (mesh.home_out_log[i]) begin
    flit_t f;
    f = mesh.home_out_log[i].flit;
    if (f.tgt != cache || f.cls == CLS_SNP) continue;
    if (f.cls == CLS_DAT) begin
      tb_error($sformatf("%s: CompData beat to the requester in cycle %0d", name, mesh.home_out_log[i].when));
      continue;
    end
    if (seen < expected.size() && f.opcode != expected[seen]) begin
      tb_error($sformatf("%s: response %0d to the requester has opcode %0d, expected %0d", name, seen, f.opcode,
                         expected[seen]));
    end
    if (f.opcode == 5'(`GHA_RSP_COMP) && (f.state != `GHA_ST_I || f.ack_cnt != 0 || f.fwd || f.err != `GHA_ERR_OK)) begin
      tb_error($sformatf("%s: Comp with state %0d, ack_cnt %0d, fwd %0d, err %0d", name, f.state, f.ack_cnt, f.fwd,
                         f.err));
    end
    seen++;
  end
  expect_equal({name, ": responses to the requester"}, seen, expected.size());
endfunction

// A stash that the home must drop, on a line that no cache holds: no stash
// snoop, the request's own row (StashOnce: one Comp and nothing else,
// WriteUnique: DBIDResp, one memory write, Comp), and one more STASH_DROP.
// The reader then reads the line, which must miss with no snoop, so the
// stash left no entry and memory holds what the image says.
task automatic expect_dropped(string what, int cache, line_t line, int kind, int target, int reader,
                              bit stash_valid = 1);
  longint drops_before;
  longint drops_after;
  done_record_t done;
  string name;
  name = $sformatf("%s, %s from %0d naming %0d", what, stash_kind_name(kind), cache, target);
  read_drops(drops_before);
  clear_logs();
  mesh.clear_port_logs();
  stash_request(cache, line, kind, target, stash_valid);
  wait_memory_quiet(40);
  done = last_done(cache, line);
  expect_own_messages(name, cache, kind);
  expect_equal({name, ": stash snoops"}, stash_snoops_in_log(), 0);
  expect_equal({name, ": snoops of the line"}, snoops_seen(line), 0);
  expect_equal({name, ": memory reads"}, reads_of(line), 0);
  expect_equal({name, ": err"}, done.err, `GHA_ERR_OK);
  expect_equal({name, ": data to the requester"}, done.had_data, 0);
  if (kind == STASH_WRITE_FULL || kind == STASH_WRITE_PTL) expect_equal({name, ": memory writes"}, writes_of(line), 1);
  else expect_equal({name, ": memory writes"}, writes_of(line), 0);
  read_drops(drops_after);
  expect_equal({name, ": STASH_DROP added"}, drops_after - drops_before, 1);

  // the entry: a miss with no snoop, granted E
  clear_logs();
  read_line(reader, line);
  expect_equal({name, ": snoops of the later read"}, snoops_seen(line), 0);
  expect_equal({name, ": memory reads of the later read"}, reads_of(line), 1);
  expect_state(reader, line, `GHA_ST_E);
  evict_line(reader, line);
endtask

task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
  logic [31:0] value;
  gha_tb.u_apb.read(addr, value);
  if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
endtask

task automatic clear_error_log();
  gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
  gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
endtask

// Stash flows

// Send a stash request without waiting for it.
task automatic send_stash(int cache, line_t line, int kind, int target);
  case (kind)
    STASH_ONCE_SHARED: while (!caches[cache].stash_once(line, 0, 4'(target))) wait_cycles(1);
    STASH_ONCE_UNIQUE: while (!caches[cache].stash_once(line, 1, 4'(target))) wait_cycles(1);
    STASH_WRITE_FULL: while (!caches[cache].write_unique(line, 1, 1, 4'(target))) wait_cycles(1);
    default: while (!caches[cache].write_unique(line, 0, 1, 4'(target))) wait_cycles(1);
  endcase
endtask

function automatic bit stash_open(line_t line);
  foreach (port_check.stash_live[h]) if (port_check.stash_live[h].line == line) return 1;
  return 0;
endfunction

function automatic bit line_open(line_t line);
  if (stash_open(line) || port_check.line_queue.exists(line)) return 1;
  for (int r = 0; r < cfg.n_req; r++) if (caches[r].line_busy(line)) return 1;
  return 0;
endfunction

// Wait until every request and stash of the line has ended at the ports,
// then give the home time for its final entry write.
task automatic wait_stash_done(line_t line, int limit = 20000);
  int waited;
  waited = 0;
  while (line_open(line) && waited < limit) begin
    wait_cycles(1);
    waited++;
  end
  if (line_open(line)) begin
    tb_error($sformatf("line %h: requests or stash still open %0d cycles later", line, limit));
    dump_state();
  end
  wait_cycles(30);
endtask

// the stash of the line that ended last at the port, and whether there was one
function automatic bit last_stash(line_t line, output port_stash_t st);
  for (int i = port_check.stash_ended.size() - 1; i >= 0; i--) begin
    if (port_check.stash_ended[i].line == line) begin
      st = port_check.stash_ended[i];
      return 1;
    end
  end
  st = '{default: '0};
  return 0;
endfunction

function automatic bit first_stash(line_t line, output port_stash_t st);
  foreach (port_check.stash_ended[i]) begin
    if (port_check.stash_ended[i].line == line) begin
      st = port_check.stash_ended[i];
      return 1;
    end
  end
  st = '{default: '0};
  return 0;
endfunction

function automatic bit last_answer(line_t line, output stash_answer_t a);
  for (int i = stash_answer_log.size() - 1; i >= 0; i--) begin
    if (stash_answer_log[i].line == line) begin
      a = stash_answer_log[i];
      return 1;
    end
  end
  a = '{default: '0};
  return 0;
endfunction

// The stash of the line went to the target with the given snoop, and the
// target pulled (and holds the grant) or declined as expected.
function automatic void expect_stash(string what, line_t line, int target, logic [2:0] snoop, bit pulled,
                                     logic [2:0] grant = `GHA_ST_E, bit held = 1);
  port_stash_t st;
  stash_answer_t a;
  if (!last_stash(line, st)) begin
    tb_error($sformatf("%s: no stash of line %h ended at the port", what, line));
    return;
  end
  expect_equal({what, ": stash target"}, st.tgt, target);
  expect_equal({what, ": stash snoop opcode"}, st.snoop, snoop);
  expect_equal({what, ": target pulled"}, st.pulled, pulled);
  if (!last_answer(line, a)) begin
    tb_error($sformatf("%s: the target never answered a stash of line %h", what, line));
    return;
  end
  if (!pulled) return;
  expect_equal({what, ": CompData beats to the target"}, st.beats, 2'b11);
  expect_equal({what, ": grant"}, a.grant, grant);
  if (held) expect_state(target, line, grant);
endfunction

// The line's entry: its presence bits and owner (-1 for none), or no entry
// when present is 0.
function automatic void expect_entry(string what, line_t line, logic [MAX_REQ-1:0] present, int owner);
  logic [MAX_REQ-1:0] seen;
  bit owned;
  int seen_owner;
  bit found;
  found = gha_tb.u_inclusion.entry_of(line, seen, owned, seen_owner);
  if (present == '0) begin
    if (found && seen != '0) tb_error($sformatf("%s: line %h still has an entry with presence %b", what, line, seen));
    return;
  end
  if (!found) begin
    tb_error($sformatf("%s: line %h has no entry, expected presence %b", what, line, present));
    return;
  end
  if (seen != present) tb_error($sformatf("%s: line %h presence %b, expected %b", what, line, seen, present));
  if (seen_owner != owner) tb_error($sformatf("%s: line %h owner %0d, expected %0d", what, line, seen_owner, owner));
endfunction

function automatic logic [MAX_REQ-1:0] bit_of(int requester);
  return MAX_REQ'(1) << requester;
endfunction

// index in the snoop log of the line's stash snoop, -1 when none
function automatic int stash_snoop_index(line_t line);
  foreach (snoop_log[i]) if (snoop_log[i].line == line && is_stash_snoop(5'(snoop_log[i].opcode))) return i;
  return -1;
endfunction

// first inbound flit on the response port from a requester with an HTID, or -1
function automatic longint response_cycle(int source, logic [`GHA_HTID_W-1:0] htid, int opcode = -1);
  foreach (mesh.home_in_log[i]) begin
    if (mesh.home_in_log[i].flit.cls != CLS_RSP || mesh.home_in_log[i].flit.src != source
        || mesh.home_in_log[i].flit.htid != htid) continue;
    if (opcode >= 0 && mesh.home_in_log[i].flit.opcode != opcode) continue;
    return mesh.home_in_log[i].when;
  end
  return -1;
endfunction

// cycle of the home's message of a class, opcode and target, -1 when none
function automatic longint home_message_cycle(logic [1:0] cls, int opcode, int target, int after = 0);
  int seen;
  seen = 0;
  foreach (mesh.home_out_log[i]) begin
    if (mesh.home_out_log[i].flit.cls != cls || mesh.home_out_log[i].flit.opcode != opcode
        || mesh.home_out_log[i].flit.tgt != target) continue;
    if (seen == after) return mesh.home_out_log[i].when;
    seen++;
  end
  return -1;
endfunction

// A line's first read from another requester: a miss that finds no entry.
task automatic expect_read_miss(string what, int reader, line_t line);
  clear_logs();
  read_line(reader, line);
  expect_equal({what, ": snoops of the later read"}, snoops_seen(line), 0);
  expect_equal({what, ": memory reads of the later read"}, reads_of(line), 1);
  expect_state(reader, line, `GHA_ST_E);
endtask

// A ReadShared from another requester is forwarded to the target, the owner.
task automatic expect_forward_from(string what, int reader, line_t line, int owner);
  clear_logs();
  read_line(reader, line);
  expect_equal({what, ": forward of the later read to the target"}, snoops_seen(line, `GHA_SNP_FWD_SHARED, owner), 1);
  expect_equal({what, ": memory reads of the later read"}, reads_of(line), 0);
  expect_state(reader, line, `GHA_ST_S);
endtask

function automatic flit_t rogue_response(int opcode, int source, logic [`GHA_HTID_W-1:0] htid);
  flit_t f;
  f = '0;
  f.cls = CLS_RSP;
  f.opcode = 5'(opcode);
  f.src = 4'(source);
  f.htid = htid;
  return f;
endfunction

// The first error logged since the log was cleared, with its requester.
task automatic expect_logged(string what, logic [3:0] error_class, int requester = -1);
  logic [31:0] value;
  gha_tb.u_apb.read(REG_ERR_STATUS, value);
  expect_equal({what, ": error log valid"}, value[0], 1);
  gha_tb.u_apb.read(REG_ERR_INFO, value);
  expect_equal({what, ": logged class"}, value[3:0], error_class);
  if (requester >= 0) expect_equal({what, ": logged requester"}, value[7:4], requester);
endtask

task automatic expect_nothing_logged(string what);
  logic [31:0] value;
  gha_tb.u_apb.read(REG_ERR_COUNT, value);
  expect_equal({what, ": ERR_COUNT"}, value, 0);
endtask

// A write stash whose own snoop reaches the target: the target gets that
// snoop (write_snoop) first and the stash snoop only after answering it,
// never two snoops at once. slow delays the target's answers.
task automatic stash_after_own_snoop(string what, line_t line, int writer, int target, int kind, bit pull,
                                     int write_snoop, int slow);
  int first;
  int stash;
  longint answer;
  caches[target].pull_pct = pull ? 100 : 0;
  mesh.home_extra_lat[CLS_RSP][target] = slow;
  wait_memory_quiet(20);
  clear_logs();
  mesh.clear_port_logs();
  send_stash(writer, line, kind, target);
  wait_stash_done(line);
  mesh.home_extra_lat[CLS_RSP][target] = 0;

  expect_own_messages(what, writer, kind);
  expect_equal({what, ": snoops to the target"}, snoops_seen(line, -1, target), 2);
  expect_equal({what, ": the write's own snoop to the target"}, snoops_seen(line, write_snoop, target, 0), 1);
  expect_equal({what, ": stash snoops to the target"}, snoops_seen(line, `GHA_SNP_STASH_UNIQUE, target, 0), 1);
  first = -1;
  stash = -1;
  foreach (snoop_log[i]) begin
    if (snoop_log[i].line != line || snoop_log[i].tgt != target) continue;
    if (snoop_log[i].opcode == write_snoop && first < 0) first = i;
    if (is_stash_snoop(5'(snoop_log[i].opcode))) stash = i;
  end
  if (first >= 0 && stash >= 0) begin
    answer = response_cycle(target, snoop_log[first].htid, `GHA_RSP_SNP_RESP);
    if (answer < 0 || snoop_log[stash].when <= answer) begin
      tb_error($sformatf("%s: stash snoop in cycle %0d, the target answered the write's snoop in cycle %0d", what,
                         snoop_log[stash].when, answer));
    end
  end
  expect_stash(what, line, target, `GHA_SNP_STASH_UNIQUE, pull);
  if (pull) expect_entry(what, line, bit_of(target), target);
  else expect_entry(what, line, '0, -1);
  expect_equal({what, ": memory writes"}, writes_of(line), 1);
endtask

// One StashOnce that the home offers to the target: Comp to the requester in
// its decision (before the target's slow answer), one memory read, the stash
// snoop, and SnpInv with acks to home to every requester in invalidated.
task automatic stash_once_offer(string what, line_t line, int requester, int target, bit unique_stash, bit pull,
                                logic [2:0] grant, logic [MAX_REQ-1:0] invalidated, int slow = 100);
  int kind;
  longint comp;
  longint answer;
  port_stash_t st;
  kind = unique_stash ? STASH_ONCE_UNIQUE : STASH_ONCE_SHARED;
  caches[target].pull_pct = pull ? 100 : 0;
  mesh.home_extra_lat[CLS_RSP][target] = slow;
  wait_memory_quiet(20);
  clear_logs();
  mesh.clear_port_logs();
  send_stash(requester, line, kind, target);
  wait_stash_done(line);
  mesh.home_extra_lat[CLS_RSP][target] = 0;

  expect_own_messages(what, requester, kind);
  expect_equal({what, ": memory reads"}, reads_of(line), 1);
  expect_equal({what, ": memory writes"}, writes_of(line), 0);
  expect_equal({what, ": stash snoops"},
               snoops_seen(line, unique_stash ? `GHA_SNP_STASH_UNIQUE : `GHA_SNP_STASH_SHARED, target, 0), 1);
  for (int r = 0; r < cfg.n_req; r++) begin
    if (r == target) continue;
    expect_equal($sformatf("%s: SnpInv with acks to home to requester %0d", what, r), snoops_seen(line, `GHA_SNP_INV, r, 0),
                 invalidated[r]);
    if (invalidated[r]) expect_state(r, line, `GHA_ST_I);
  end
  expect_equal({what, ": snoops"}, snoops_seen(line), 1 + $countones(invalidated));
  expect_stash(what, line, target, unique_stash ? `GHA_SNP_STASH_UNIQUE : `GHA_SNP_STASH_SHARED, pull, grant);

  // the Comp leaves in the decision, ahead of the target's late answer
  comp = home_message_cycle(CLS_RSP, `GHA_RSP_COMP, requester);
  if (last_stash(line, st)) begin
    answer = st.answered;
    if (comp < 0 || answer < 0 || comp >= answer) begin
      tb_error($sformatf("%s: Comp to the requester in cycle %0d, the target answered in cycle %0d", what, comp, answer));
    end
  end
endtask

// A write stash whose target pulls at once while the memory write's B is
// late, with an AtomicLoad and a WriteUniqueFull of the line waiting behind
// it. hold keeps the B until 100 cycles after the target's CompAck. Nothing
// of the waiting requests may reach the line before the B, and the memory
// model reports two accesses of the line in flight at once.
task automatic stash_with_late_b(string what, line_t line, int writer, int target, int atomic_from, int write_from,
                                 bit hold);
  longint b_cycle;
  longint acked;
  longint first_action;
  longint dbid;
  int waited;
  port_stash_t st;
  caches[target].pull_pct = 100;
  wait_memory_quiet(20);
  clear_logs();
  mesh.clear_port_logs();
  gha_tb.u_axi.b_seen.delete();
  mem_write_allow.delete();
  mem_write_hold = hold;
  send_stash(writer, line, STASH_WRITE_FULL, target);
  waited = 0;
  while (arrival_of(writer, line) < 0 && waited < 1000) begin
    wait_cycles(1);
    waited++;
  end
  if (atomic_from >= 0) do_atomic(atomic_from, `GHA_REQ_ATOMIC_LOAD, line, 6'h08, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h11);
  if (write_from >= 0) do_write_unique(write_from, line, 1);

  // the B is let go 100 cycles after the CompAck
  b_cycle = -1;
  acked = -1;
  waited = 0;
  while ((line_open(line) || (atomic_from >= 0 && caches[atomic_from].atomics.num() > 0)) && waited < 20000) begin
    wait_cycles(1);
    waited++;
    if (acked < 0 && last_stash(line, st) && st.acked >= 0) acked = st.acked;
    // without a CompAck the B is let go after 2,000 cycles, and the case fails below
    if (mem_write_hold && ((acked >= 0 && cycle >= acked + 100) || waited >= 2000)) mem_write_hold = 0;
    if (b_cycle < 0 && gha_tb.u_axi.b_seen.exists(line)) b_cycle = cycle;
  end
  mem_write_hold = 0;
  wait_stash_done(line);
  if (atomic_from >= 0) wait_atomics(atomic_from);
  if (acked < 0 || b_cycle < 0) begin
    tb_error($sformatf("%s: CompAck in cycle %0d, the write's B in cycle %0d", what, acked, b_cycle));
    return;
  end
  if (acked >= b_cycle) tb_error($sformatf("%s: the target's CompAck (cycle %0d) came after the B (cycle %0d)", what,
                                           acked, b_cycle));
  expect_stash(what, line, target, `GHA_SNP_STASH_UNIQUE, 1, `GHA_ST_E, atomic_from < 0 && write_from < 0);

  // nothing of the later requests before the B, the DBIDResp of the atomic aside
  foreach (ar_log[i]) begin
    if (ar_log[i].line == line && ar_log[i].when <= b_cycle) begin
      tb_error($sformatf("%s: AR of the line in cycle %0d, before the write's B in cycle %0d", what, ar_log[i].when,
                         b_cycle));
    end
  end
  first_action = first_home_action(line, acked);
  if (first_action >= 0 && first_action <= b_cycle) begin
    tb_error($sformatf("%s: snoop or AR of the line in cycle %0d, before the write's B in cycle %0d", what,
                       first_action, b_cycle));
  end
  if (write_from >= 0) begin
    dbid = home_message_cycle(CLS_RSP, `GHA_RSP_DBID, write_from);
    if (dbid >= 0 && dbid <= b_cycle) begin
      tb_error($sformatf("%s: DBIDResp of the later WriteUniqueFull in cycle %0d, before the B in cycle %0d", what, dbid,
                         b_cycle));
    end
  end
  if (atomic_from >= 0 || write_from >= 0) begin
    expect_equal({what, ": the later requests snoop the target, which pulled"}, snoops_seen(line, -1, target) >= 2, 1);
  end
endtask

// A stash of a line that misses in a set whose every way is busy: requester
// 0 owns every line of the set and requester 1 reads them all while the
// forwards reach 0 late. Requester 2 sends the stash to 3, and the reader,
// when there is one, reads the line right behind it. The stash snoop leaves
// in the decision, the CompData and the final entry wait for the recall,
// and the set never holds the line twice.
task automatic busy_set_stash(string what, line_t base, int kind, bit pull, int reader, output longint data_wait);
  int ways;
  int slow;
  int recalled;
  int waited;
  int stash_index;
  longint recall_first;
  longint recall_last;
  line_t line;
  port_stash_t st;
  ways = (cfg.n_req > 4) ? 16 : 8;
  slow = 400;
  line = same_set_line(base, ways);
  data_wait = -1;
  // no eviction may take a line of the set away from requester 0
  cfg.miss_queue = 2 * ways;
  cfg.capacity = 100000;
  for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));
  mesh.cache_extra_lat[CLS_SNP][0] = slow;
  clear_logs();
  mesh.clear_port_logs();
  for (int i = 0; i < ways; i++) do_load(1, same_set_line(base, i));
  waited = 0;
  for (int i = 0; i < ways; i++) begin
    while (snoops_seen(same_set_line(base, i), `GHA_SNP_FWD_SHARED, 0) == 0 && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
  end
  if (waited >= 5000) tb_error($sformatf("%s: the reads of the set's lines were not all forwarded to requester 0", what));
  clear_logs();
  caches[3].pull_pct = pull ? 100 : 0;
  send_stash(2, line, kind, 3);
  waited = 0;
  while (arrival_of(2, line) < 0 && waited < 1000) begin
    wait_cycles(1);
    waited++;
  end
  if (reader >= 0) do_load(reader, line);
  waited = 0;
  // until every snoop, the recall's included, has been answered
  while ((line_open(line) || !all_idle()) && waited < 20000) begin
    wait_cycles(1);
    waited++;
    if (gha_tb.u_inclusion.ways_holding(line) > 1) begin
      tb_error($sformatf("%s: set %0d holds line %h in %0d ways", what, set_of(line), line,
                         gha_tb.u_inclusion.ways_holding(line)));
    end
  end
  mesh.cache_extra_lat[CLS_SNP][0] = 0;
  wait_stash_done(line);
  wait_memory_quiet(20);
  // The stash's final entry write follows the recall's FILL, and the specification gives it no
  // bound when T's entry needed a recall, so the entry is read once it settles, within 500 cycles.
  waited = 0;
  while (gha_tb.u_inclusion.ways_holding(line) != ((pull || reader >= 0) ? 1 : 0) && waited < 500) begin
    wait_cycles(1);
    waited++;
  end
  expect_equal({what, ": ways holding the line"}, gha_tb.u_inclusion.ways_holding(line), (pull || reader >= 0) ? 1 : 0);

  // one line of the set recalled, after the stash snoop
  recalled = 0;
  recall_first = -1;
  recall_last = -1;
  for (int i = 0; i < ways; i++) begin
    line_t other;
    other = same_set_line(base, i);
    if (caches[0].get_state(other) == `GHA_ST_I && caches[1].get_state(other) == `GHA_ST_I) recalled++;
    foreach (snoop_log[k]) begin
      if (snoop_log[k].line != other) continue;
      if (recall_first < 0 || snoop_log[k].when < recall_first) recall_first = snoop_log[k].when;
      if (snoop_log[k].when > recall_last) recall_last = snoop_log[k].when;
    end
  end
  expect_equal({what, ": lines of the set recalled"}, recalled, 1);
  stash_index = stash_snoop_index(line);
  if (stash_index < 0 || recall_first < 0) begin
    tb_error($sformatf("%s: stash snoop index %0d, first recall snoop in cycle %0d", what, stash_index, recall_first));
  end else if (snoop_log[stash_index].when >= recall_first) begin
    tb_error($sformatf("%s: stash snoop in cycle %0d, after the recall's first snoop in cycle %0d", what,
                       snoop_log[stash_index].when, recall_first));
  end
  expect_stash(what, line, 3, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, pull);
  if (pull && last_stash(line, st)) begin
    if (st.data_first <= recall_last) begin
      tb_error($sformatf("%s: CompData to the target in cycle %0d, before the recall's last snoop in cycle %0d", what,
                         st.data_first, recall_last));
    end
    data_wait = st.data_first - st.answered;
  end
  if (reader >= 0) expect_equal({what, ": the reader holds the line"}, caches[reader].get_state(line) != `GHA_ST_I, 1);
endtask

// requests the target sends of a line it does not hold
localparam int OWN_LOAD = 0;
localparam int OWN_STORE = 1;
localparam int OWN_WRITE_FULL = 2;
localparam int OWN_WRITE_PTL = 3;
localparam int OWN_ATOMIC = 4;
localparam int OWN_CLEAN_SHARED = 5;
localparam int OWN_CLEAN_INVALID = 6;
localparam int OWN_STASH_ONCE = 7;
localparam int OWN_KINDS = 8;

function automatic string own_name(int own);
  case (own)
    OWN_LOAD: return "ReadShared";
    OWN_STORE: return "ReadUnique";
    OWN_WRITE_FULL: return "WriteUniqueFull";
    OWN_WRITE_PTL: return "WriteUniquePtl";
    OWN_ATOMIC: return "AtomicLoad";
    OWN_CLEAN_SHARED: return "CleanShared";
    OWN_CLEAN_INVALID: return "CleanInvalid";
    default: return "StashOnceUnique";
  endcase
endfunction

task automatic own_request(int cache, line_t line, int own, int other);
  case (own)
    OWN_LOAD: do_load(cache, line);
    OWN_STORE: do_store(cache, line);
    OWN_WRITE_FULL: do_write_unique(cache, line, 1);
    OWN_WRITE_PTL: do_write_unique(cache, line, 0);
    OWN_ATOMIC: do_atomic(cache, `GHA_REQ_ATOMIC_LOAD, line, 6'h10, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 64'h5);
    OWN_CLEAN_SHARED: do_clean(cache, line, 0);
    OWN_CLEAN_INVALID: do_clean(cache, line, 1);
    default: while (!caches[cache].stash_once(line, 1, 4'(other))) wait_cycles(1);
  endcase
endtask

task automatic wait_own(int cache, line_t line);
  wait_line(cache, line);
  wait_atomics(cache);
endtask

// evict the line when the cache holds it
task automatic evict_if_held(int cache, line_t line);
  if (caches[cache].get_state(line) != `GHA_ST_I) evict_line(cache, line);
endtask

// cycle of the last inbound flit of a class, opcode, source and tracker, -1 when fewer than `count` came
function automatic longint inbound_cycle(logic [1:0] cls, int opcode, int source, int htid, int count);
  int seen;
  longint when;
  seen = 0;
  when = -1;
  foreach (mesh.home_in_log[i]) begin
    flit_t f;
    f = mesh.home_in_log[i].flit;
    if (f.cls != cls || f.opcode != opcode || f.src != source || f.htid != htid) continue;
    seen++;
    when = mesh.home_in_log[i].when;
  end
  return seen >= count ? when : -1;
endfunction

task automatic wait_inbound(logic [1:0] cls, int opcode, int source, int htid, int count, string what);
  int waited;
  waited = 0;
  while (inbound_cycle(cls, opcode, source, htid, count) < 0 && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  if (inbound_cycle(cls, opcode, source, htid, count) < 0) tb_error($sformatf("%s never reached the home", what));
endtask

// A target's SnpResp with data to its stash snoop, then two SnpRespData beats filled with `fill`.
// The SnpResp must be logged as UNEXPECTED_RSP; the log is cleared for the beats.
task automatic send_stray_answer(string what, int target, int htid, logic [7:0] fill);
  flit_t f;
  f = rogue_response(`GHA_RSP_SNP_RESP, target, htid);
  f.with_data = 1'b1;
  f.pass_dirty = 1'b1;
  mesh.rogue[CLS_RSP].push_back(f);
  wait_inbound(CLS_RSP, `GHA_RSP_SNP_RESP, target, htid, 1, {what, ": SnpResp with data"});
  wait_cycles(2);
  expect_logged({what, ": SnpResp with data"}, ERRC_UNEXPECTED_RSP, target);
  clear_error_log();
  for (int b = 0; b < 2; b++) begin
    f = '0;
    f.cls = CLS_DAT;
    f.opcode = {2'b0, `GHA_DAT_SNP_RESP_DATA};
    f.src = 4'(target);
    f.htid = 7'(htid);
    f.beat = b[0];
    f.data = {32{fill}};
    mesh.rogue[CLS_DAT].push_back(f);
  end
  wait_inbound(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, target, htid, 2, {what, ": stray beats"});
endtask
