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
