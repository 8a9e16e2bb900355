// Trace capture of two events beside the port log, shared by the event timing tests

// Start a capture of every sample with `group` stored and events `evt0` and `evt1`.
task automatic open_capture(int group, int evt0, int evt1);
  gha_tb.u_dbg.begin_stretch(first);
  gha_tb.u_dbg.clear_program();
  gha_tb.u_dbg.set_lane(0, 4'(group));
  gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(evt0) | (32'(evt1) << 8));
  wait_cycles(8);
  gha_tb.u_dbg.start_trace(0, 0, 4'b0000, 0);
  wait_cycles(8);
endtask

task automatic close_capture(output dbg_entry_t entries[$]);
  logic [31:0] status;
  wait_idle();
  wait_cycles(20);
  gha_tb.u_dbg.stop_trace();
  gha_tb.u_dbg.wait_trace_done(200, status);
  gha_tb.u_dbg.read_trace(entries, status);
endtask

// cycles of the samples in which event bit `index` (0 or 1) is set
function automatic void event_cycles(const ref dbg_entry_t entries[$], input int index, output longint found[$]);
  found.delete();
  foreach (entries[i]) if (entries[i].bits[106+index]) found.push_back(entries[i].when);
endfunction

// port cycles after `from` in which `group` is valid, with the HTID when `htid` is not negative
function automatic void port_cycles(int group, longint from, longint to, int htid, output longint found[$]);
  found.delete();
  for (longint t = from; t < to && t < dbg_samples.size(); t++) begin
    logic [63:0] lane;
    lane = dbg_samples[t].group[group];
    if (lane[`GHA_LANE_VALID] && (htid < 0 || int'(lane[`GHA_LANE_HTID]) == htid)) found.push_back(t);
  end
endfunction

function automatic string cycle_list(longint cycles[$]);
  string text;
  text = "";
  foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
  return cycles.size() == 0 ? " none" : text;
endfunction

function automatic void expect_cycles(string what, longint seen[$], longint expected[$]);
  bit same;
  same = seen.size() == expected.size();
  foreach (seen[i]) if (same && seen[i] != expected[i]) same = 0;
  if (!same) tb_error($sformatf("%s: seen in cycles%s, expected%s", what, cycle_list(seen), cycle_list(expected)));
  else note($sformatf("%s: cycles%s", what, cycle_list(seen)));
endfunction
