// Pipeline and tracker probe groups and op events on single requests with no contention
`include "gha_defs.vh"

// Every run traces one group on lane 0 while one ReadShared goes through an
// idle home. The expected samples follow from the pipeline stages: a request
// on the port in cycle t issues at S1 in t + 1, is allocated at S2 and shown
// at S3 in t + 3, and decides at S5 in t + 5. Its HTID is the ID of its AR.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [5:0] TAG = 6'h1D;
  localparam int OP_NEW = 0;
  localparam int OP_RECALL_OPCODE = `GHA_REQ_CLEAN_INVALID;

  int serial;

  function automatic line_t fresh_line();
    serial++;
    return {TAG, 36'(serial * 7919)};
  endfunction

  // first port sample of a group, after `from`, that names the line (or the HTID when line is 0)
  function automatic longint find_port(longint from, int group, line_t line, logic [6:0] htid, logic [3:0] opcode);
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] lane;
      lane = dbg_samples[t].group[group];
      if (!lane[`GHA_LANE_VALID]) continue;
      if (line != 0 && lane[`GHA_LANE_LINE] == line) return t;
      if (line == 0 && lane[`GHA_LANE_HTID] == htid && lane[`GHA_LANE_OPCODE] == opcode) return t;
    end
    return -1;
  endfunction

  // One load of `line` by `cache` with `group` traced on lane 0, every valid sample stored.
  task automatic traced_load(int group, int cache, line_t line, output longint seen, output logic [6:0] htid,
                             output dbg_entry_t entries[$]);
    longint first;
    logic [31:0] status;
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.set_lane(0, 4'(group));
    gha_tb.u_dbg.start_trace(0, 0, 4'b0001, 0);
    wait_cycles(8);
    if (!caches[cache].load(line)) tb_error($sformatf("cache %0d refused a directed load", cache));
    wait_idle();
    wait_cycles(40);
    gha_tb.u_dbg.stop_trace();
    gha_tb.u_dbg.wait_trace_done(200, status);
    gha_tb.u_dbg.read_trace(entries, status);
    seen = find_port(first, `GHA_PRB_REQ_IN, line, 7'h0, 4'h0);
    if (seen < 0) tb_error($sformatf("load of line %h never reached the port", line));
    htid = 7'h0;
  endtask

  // the entry of one cycle, or an invalid lane
  function automatic logic [63:0] entry_at(dbg_entry_t entries[$], longint when);
    foreach (entries[i]) if (entries[i].when == when) return entries[i].bits[63:0];
    return 64'h0;
  endfunction

  task automatic expect_lane(string what, logic [63:0] seen, logic [63:0] expected, logic [63:0] care = '1);
    if ((seen & care) !== (expected & care)) begin
      tb_error($sformatf("%s: lane %h, expected %h (care %h)", what, seen, expected, care));
    end
  endtask

  // A miss and then a hit by another cache, each traced once for every group.
  task automatic miss_and_hit(int first_cache, int second_cache);
    line_t line;
    longint seen;
    logic [6:0] htid;
    logic [6:0] unused_htid;
    longint ar;
    dbg_entry_t entries[$];
    logic [63:0] lane;
    logic [3:0] miss_way;
    logic [63:0] way_care;
    int groups[5] = '{`GHA_PRB_PIPE_ISSUE, `GHA_PRB_TRK_ALLOC, `GHA_PRB_SF_LOOKUP, `GHA_PRB_PIPE_DECIDE,
                      `GHA_PRB_TRK_FREE};

    way_care = ~(64'hF << 59);
    for (int pass = 0; pass < 2; pass++) begin
      int cache;
      cache = pass == 0 ? first_cache : second_cache;
      foreach (groups[g]) begin
        string what;
        // every run needs the same directory state, so each takes a fresh line first loaded
        // by the first cache when the pass looks at the hit
        line = fresh_line();
        if (pass == 1) begin
          if (!caches[first_cache].load(line)) tb_error("cache refused the first load of a hit pair");
          wait_idle();
          wait_cycles(10);
        end
        traced_load(groups[g], cache, line, seen, unused_htid, entries);
        what = $sformatf("%s, group %0d, request in cycle %0d", pass == 0 ? "miss" : "hit", groups[g], seen);

        // HTID from the port: the AR of a miss, the snoop of a hit
        if (pass == 0) begin
          ar = find_port(seen, `GHA_PRB_AXI_AR, line, 7'h0, 4'h0);
          if (ar < 0) begin
            tb_error($sformatf("%s: no AR", what));
            continue;
          end
          htid = dbg_samples[ar].group[`GHA_PRB_AXI_AR][`GHA_LANE_HTID];
          if (ar > seen + 6) tb_error($sformatf("%s: AR in cycle %0d", what, ar));
        end else begin
          ar = find_port(seen, `GHA_PRB_SNP_OUT, line, 7'h0, 4'h0);
          if (ar < 0) begin
            tb_error($sformatf("%s: no snoop", what));
            continue;
          end
          htid = dbg_samples[ar].group[`GHA_PRB_SNP_OUT][`GHA_LANE_HTID];
        end

        case (groups[g])
          `GHA_PRB_PIPE_ISSUE: begin
            expect_lane(what, entry_at(entries, seen + 1), dbg_header(1, 4'(OP_NEW), 4'(cache), 7'h0, line, 6'h0));
          end
          `GHA_PRB_TRK_ALLOC: begin
            expect_lane(what, entry_at(entries, seen + 3),
                        dbg_header(1, `GHA_REQ_READ_SHARED, 4'(cache), htid, line, 6'h0));
          end
          `GHA_PRB_SF_LOOKUP: begin
            lane = entry_at(entries, seen + 5);
            expect_lane(what, lane, dbg_header(1, 4'(OP_NEW), 4'(cache), htid, line, {5'h0, 1'(pass)}), way_care);
            // the hit finds the line in the way that its miss chose
            if (pass == 1 && lane[62:59] !== miss_way) begin
              tb_error($sformatf("%s: hit in way %0d, the miss chose way %0d", what, lane[62:59], miss_way));
            end
            if (pass == 0) miss_way = lane[62:59];
          end
          `GHA_PRB_PIPE_DECIDE: begin
            // a miss reads memory, a hit on the first cache's E line forwards from it
            expect_lane(what, entry_at(entries, seen + 5),
                        dbg_header(1, `GHA_REQ_READ_SHARED, 4'(cache), htid, line,
                                   pass == 0 ? 6'b000100 : 6'b000011));
          end
          default: begin
            longint ack;
            ack = find_port(seen, `GHA_PRB_RSP_IN, 0, htid, 4'(`GHA_RSP_COMP_ACK));
            if (entries.size() != 1) begin
              tb_error($sformatf("%s: %0d trackers freed, expected 1", what, entries.size()));
            end else begin
              expect_lane(what, entries[0].bits[63:0],
                          dbg_header(1, `GHA_REQ_READ_SHARED, 4'(cache), htid, 42'h0, 6'h0));
              if (ack < 0 || entries[0].when <= ack) begin
                tb_error($sformatf("%s: freed in cycle %0d, CompAck in cycle %0d", what, entries[0].when, ack));
              end
            end
          end
        endcase
        note($sformatf("%s: %0d entries, HTID %0d", what, entries.size(), htid));
      end
    end
  endtask

  // Fill one set from one cache so that the next miss recalls a victim, and look for the recall
  // tracker's free.
  task automatic recall_free(int cache);
    line_t base;
    line_t lines[$];
    longint seen;
    logic [6:0] htid;
    dbg_entry_t entries[$];
    int recalls;

    base = fresh_line();
    for (int d = 0; lines.size() < gha_tb.SF_WAYS + 1 && d < 4096; d++) begin
      line_t candidate;
      candidate = base ^ (line_t'(d) << cfg.set_w) ^ line_t'(d);
      if (set_of(candidate) == set_of(base)) lines.push_back(candidate);
    end
    if (lines.size() < gha_tb.SF_WAYS + 1) tb_error("could not build lines of one set");
    for (int i = 0; i < gha_tb.SF_WAYS; i++) begin
      if (!caches[cache].load(lines[i])) tb_error("cache refused a load that fills the set");
      wait_idle();
    end
    traced_load(`GHA_PRB_TRK_FREE, cache, lines[gha_tb.SF_WAYS], seen, htid, entries);
    recalls = 0;
    foreach (entries[i]) begin
      if (entries[i].bits[58]) begin
        recalls++;
        expect_lane("recall free", entries[i].bits[63:0],
                    dbg_header(1, 4'(OP_RECALL_OPCODE), 4'h0, entries[i].bits[15:9], 42'h0, 6'h1));
      end
    end
    if (recalls != 1) tb_error($sformatf("the set-filling miss freed %0d recall trackers, expected 1", recalls));
    note($sformatf("recall free: %0d trackers freed, %0d of them recalls", entries.size(), recalls));
  endtask

  // OP_ISSUE and SF_MISS on a miss, with every sample stored: OP_ISSUE comes with every PIPE_ISSUE
  // sample and SF_MISS in the S4 cycle of the miss, t + 4.
  task automatic events_on_miss(int cache);
    longint first;
    longint seen;
    logic [31:0] status;
    dbg_entry_t entries[$];
    line_t line;
    int issues;
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_PIPE_ISSUE);
    gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(`GHA_EVT_OP_ISSUE) | (32'(`GHA_EVT_SF_MISS) << 8));
    wait_cycles(8);
    gha_tb.u_dbg.start_trace(0, 0, 4'b0000, 0);
    wait_cycles(8);
    line = fresh_line();
    if (!caches[cache].load(line)) tb_error("cache refused the load of the event run");
    wait_idle();
    wait_cycles(20);
    gha_tb.u_dbg.stop_trace();
    gha_tb.u_dbg.wait_trace_done(200, status);
    gha_tb.u_dbg.read_trace(entries, status);
    seen = find_port(first, `GHA_PRB_REQ_IN, line, 7'h0, 4'h0);
    if (seen < 0 || entries.size() == 0 || entries[0].when >= seen || entries[entries.size()-1].when <= seen + 4) begin
      tb_error($sformatf("event run: request in cycle %0d, %0d entries", seen, entries.size()));
      return;
    end
    issues = 0;
    foreach (entries[i]) begin
      logic [63:0] lane;
      logic [1:0] evt;
      lane = entries[i].bits[63:0];
      evt = entries[i].bits[107:106];
      if (evt[0] !== lane[`GHA_LANE_VALID]) begin
        tb_error($sformatf("event run: sample %0d has OP_ISSUE %b and PIPE_ISSUE valid %b", entries[i].when, evt[0],
                           lane[`GHA_LANE_VALID]));
      end
      issues += evt[0];
      if (evt[1] !== (entries[i].when == seen + 4)) begin
        tb_error($sformatf("event run: sample %0d has SF_MISS %b, the miss was at S4 in cycle %0d", entries[i].when,
                           evt[1], seen + 4));
      end
    end
    if (issues == 0 || entry_at(entries, seen + 1) == 64'h0) tb_error("event run: the request's issue was not seen");
    note($sformatf("event run: %0d ops issued in %0d samples, request in cycle %0d", issues, entries.size(), seen));
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    miss_and_hit(1, 2);
    events_on_miss(1);
    recall_free(3);
  endtask

endmodule
