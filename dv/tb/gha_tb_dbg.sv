// Debug unit agent: port log for the model, register access and trace checks
`include "gha_defs.vh"

module gha_tb_dbg;
  import gha_tb_pkg::*;

  // cycle 0 of the specification as a testbench cycle
  longint released;
  event   sampled;

  function automatic longint now();
    return longint'(cycle) - released;
  endfunction

  // Stash snoops waiting for their target's answer, by HTID. The answer of T to a write's own snoop
  // comes before the stash snoop, so a SnpResp from T to a waiting HTID is the decline.
  logic [3:0] stash_snooped[int];

  function automatic void track_stash_snoops();
    if (gha_tb.s_rsp_valid && stash_snooped.exists(int'(gha_tb.s_rsp_htid))
        && stash_snooped[int'(gha_tb.s_rsp_htid)] == gha_tb.s_rsp_src
        && (gha_tb.s_rsp_opcode == `GHA_RSP_SNP_RESP || gha_tb.s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL)) begin
      stash_snooped.delete(int'(gha_tb.s_rsp_htid));
    end
    if (gha_tb.m_snp_valid
        && (gha_tb.m_snp_opcode == `GHA_SNP_STASH_UNIQUE || gha_tb.m_snp_opcode == `GHA_SNP_STASH_SHARED)) begin
      stash_snooped[int'(gha_tb.m_snp_htid)] = gha_tb.m_snp_tgt;
    end
  endfunction

  // port log

  function automatic dbg_sample_t port_sample();
    dbg_sample_t sample;
    bit ar;
    bit r;
    bit aw;
    bit b;
    sample = '0;
    ar = gha_tb.m_axi_arvalid && gha_tb.m_axi_arready;
    r = gha_tb.m_axi_rvalid && gha_tb.m_axi_rready;
    aw = gha_tb.m_axi_awvalid && gha_tb.m_axi_awready;
    b = gha_tb.m_axi_bvalid && gha_tb.m_axi_bready;

    // REQ_IN: opcode bits 3:0, bit 4 and stash_valid in the extra bits, the stash target as HTID
    sample.group[`GHA_PRB_REQ_IN] = dbg_header(
        gha_tb.s_req_valid,
        gha_tb.s_req_opcode[3:0],
        gha_tb.s_req_src,
        {3'h0, gha_tb.u_dut.s_req_stash_tgt},
        gha_tb.s_req_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W],
        {
          2'h0, gha_tb.u_dut.s_req_stash_valid, gha_tb.s_req_opcode[4], gha_tb.s_req_qos
        }
    );
    sample.group[`GHA_PRB_SNP_OUT] = dbg_header(
        gha_tb.m_snp_valid,
        {
          1'b0, gha_tb.m_snp_opcode
        },
        gha_tb.m_snp_tgt,
        gha_tb.m_snp_htid,
        gha_tb.m_snp_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W],
        {
          1'b0, gha_tb.m_snp_fwd_id, gha_tb.m_snp_ack_to_req
        }
    );
    sample.group[`GHA_PRB_RSP_IN] = dbg_header(
        gha_tb.s_rsp_valid,
        {
          1'b0, gha_tb.s_rsp_opcode
        },
        gha_tb.s_rsp_src,
        gha_tb.s_rsp_htid,
        42'h0,
        {
          gha_tb.s_rsp_from_buf, gha_tb.s_rsp_pass_dirty, gha_tb.s_rsp_with_data, gha_tb.s_rsp_state
        }
    );
    sample.group[`GHA_PRB_RSP_OUT] = dbg_header(
        gha_tb.m_rsp_valid,
        {
          1'b0, gha_tb.m_rsp_opcode
        },
        gha_tb.m_rsp_tgt,
        gha_tb.m_rsp_htid,
        42'h0,
        {
          gha_tb.m_rsp_err, gha_tb.m_rsp_fwd, gha_tb.m_rsp_state
        }
    );
    sample.group[`GHA_PRB_DAT_IN] = dbg_header(
        gha_tb.s_dat_valid,
        {
          2'b0, gha_tb.s_dat_opcode
        },
        gha_tb.s_dat_src,
        gha_tb.s_dat_htid,
        42'h0,
        {
          4'h0, gha_tb.s_dat_poison, gha_tb.s_dat_beat
        }
    );
    sample.group[`GHA_PRB_DAT_OUT] = dbg_header(
        gha_tb.m_dat_valid,
        {
          2'b0, gha_tb.m_dat_opcode
        },
        gha_tb.m_dat_tgt,
        gha_tb.m_dat_htid,
        42'h0,
        {
          1'b0, gha_tb.m_dat_state, gha_tb.m_dat_poison, gha_tb.m_dat_beat
        }
    );
    sample.group[`GHA_PRB_AXI_AR] =
        dbg_header(ar, 4'h0, 4'h0, gha_tb.m_axi_arid, gha_tb.m_axi_araddr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 6'h0);
    sample.group[`GHA_PRB_AXI_R] =
        dbg_header(r, 4'h0, 4'h0, gha_tb.m_axi_rid, 42'h0, {3'h0, gha_tb.m_axi_rlast, gha_tb.m_axi_rresp});
    sample.group[`GHA_PRB_AXI_AW] =
        dbg_header(aw, 4'h0, 4'h0, gha_tb.m_axi_awid, gha_tb.m_axi_awaddr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 6'h0);
    sample.group[`GHA_PRB_AXI_B] = dbg_header(b, 4'h0, 4'h0, gha_tb.m_axi_bid, 42'h0, {4'h0, gha_tb.m_axi_bresp});

    // events with a port view
    sample.events[`GHA_EVT_CYCLE] = 1'b1;
    sample.events[`GHA_EVT_REQ_ACCEPT] = gha_tb.s_req_valid && int'(gha_tb.s_req_src) < cfg.n_req
                                         && gha_tb.dom_ack[gha_tb.s_req_src];
    sample.events[`GHA_EVT_SNP_SENT] = gha_tb.m_snp_valid;
    sample.events[`GHA_EVT_SNP_RESP] = gha_tb.s_rsp_valid && gha_tb.s_rsp_opcode == `GHA_RSP_SNP_RESP;
    sample.events[`GHA_EVT_FWD] = gha_tb.m_snp_valid
        && (gha_tb.m_snp_opcode == `GHA_SNP_FWD_SHARED || gha_tb.m_snp_opcode == `GHA_SNP_FWD_UNIQUE);
    sample.events[`GHA_EVT_AXI_AR] = ar;
    sample.events[`GHA_EVT_AXI_R_BEAT] = r;
    sample.events[`GHA_EVT_AXI_AW] = aw;
    sample.events[`GHA_EVT_AXI_B] = b;
    sample.events[`GHA_EVT_RSP_SENT] = gha_tb.m_rsp_valid;
    sample.events[`GHA_EVT_DAT_SENT] = gha_tb.m_dat_valid;
    sample.events[`GHA_EVT_COMP_STALE] = gha_tb.m_rsp_valid && gha_tb.m_rsp_opcode == `GHA_RSP_COMP_STALE;
    sample.events[`GHA_EVT_STASH_SNP] = gha_tb.m_snp_valid
        && (gha_tb.m_snp_opcode == `GHA_SNP_STASH_UNIQUE || gha_tb.m_snp_opcode == `GHA_SNP_STASH_SHARED);
    sample.events[`GHA_EVT_STASH_PULL] = gha_tb.s_rsp_valid && gha_tb.s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL;
    sample.events[`GHA_EVT_STASH_DECLINE] = gha_tb.s_rsp_valid && gha_tb.s_rsp_opcode == `GHA_RSP_SNP_RESP
        && stash_snooped.exists(int'(gha_tb.s_rsp_htid)) && stash_snooped[int'(gha_tb.s_rsp_htid)] == gha_tb.s_rsp_src;
    sample.irq = gha_tb.irq;
    return sample;
  endfunction

  always @(posedge gha_tb.clk) begin
    if (!gha_tb.rst_n) begin
      released = longint'(cycle) + 1;
      dbg_samples.delete();
      stash_snooped.delete();
      dbg_ctrl_log.delete();
      dbg_engine_reads.delete();
      dbg_model.reset_regs();
    end else begin
      if (now() != dbg_samples.size()) tb_error($sformatf("debug port log out of step at cycle %0d", now()));
      dbg_samples.push_back(port_sample());
      track_stash_snoops();
    end
    ->sampled;
  end

  // register access

  // Set from START until a status read shows the capture done. While it
  // is set the model leaves the read pointer alone.
  bit trace_may_run;

  // Write through the APB master and keep the model's registers and the
  // control log in step. Returns PSLVERR. The read pointer is left to the
  // tasks that know whether a capture runs.
  task automatic write_strobed(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe, output bit slverr);
    logic [31:0] unused;
    longint done_at;
    gha_tb.u_apb.write_strobe = strobe;
    gha_tb.u_apb.access(1, addr, data, unused, slverr);
    gha_tb.u_apb.write_strobe = 4'hf;
    done_at = now();
    if (addr != REG_DBG_TRACE_RD_PTR || !trace_may_run) dbg_model.write(addr, data, strobe);
    if (addr == REG_DBG_TRACE_CMD && strobe[0] && data[0]) trace_may_run = 1;
    if (addr == REG_DBG_TRIG_CTRL && strobe[0]) dbg_ctrl_log.push_back('{done_at + 1, DBG_CTRL_ARM, data});
    if (addr == REG_DBG_TRIG_STATUS && strobe[1]) begin
      dbg_ctrl_log.push_back('{done_at - 3, DBG_CTRL_CLEAR, data & 32'h300});
    end
    if (addr == REG_DBG_TRACE_CMD && strobe[0]) begin
      if (data[0]) dbg_ctrl_log.push_back('{done_at + 1, DBG_CTRL_START, data});
      else if (data[1]) dbg_ctrl_log.push_back('{done_at, DBG_CTRL_STOP, data});
    end
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    bit slverr;
    write_strobed(addr, data, 4'hf, slverr);
    if (slverr) tb_error($sformatf("APB write to %h answered PSLVERR", addr));
  endtask

  // Read, and note the cycle whose value it returns: the first cycle of
  // the access phase.
  task automatic read_checked(logic [11:0] addr, output logic [31:0] value, output bit slverr, output longint seen_at);
    gha_tb.u_apb.access(0, addr, 32'h0, value, slverr);
    seen_at = now() - gha_tb.u_apb.last_wait;
    if ($isunknown(value))
      tb_error($sformatf("read of %h in cycle %0d returned unknown bits %h", addr, seen_at, value));
    if (addr == REG_DBG_TRACE_STATUS && value[2] && !value[0]) trace_may_run = 0;
    if (addr == reg_dbg_rd_data(3) && !trace_may_run) begin
      dbg_model.regs[REG_DBG_TRACE_RD_PTR] = (dbg_model.regs[REG_DBG_TRACE_RD_PTR] + 1) % DBG_DEPTH;
    end
    if (addr == REG_DBG_TRIG_STATUS || addr == reg_dbg_cnt_val(0) || addr == reg_dbg_cnt_val(1)) begin
      dbg_engine_reads.push_back('{seen_at, addr, value});
    end
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] value);
    bit slverr;
    longint seen_at;
    read_checked(addr, value, slverr, seen_at);
    if (slverr) tb_error($sformatf("APB read of %h answered PSLVERR", addr));
  endtask

  // the sample from which the last control write applies
  function automatic longint last_effect();
    return dbg_ctrl_log.size() > 0 ? dbg_ctrl_log[dbg_ctrl_log.size()-1].when : -1;
  endfunction

  // programming

  task automatic set_lane(int lane, logic [3:0] group);
    write(reg_dbg_lane_sel(lane), 32'(group));
  endtask

  task automatic set_comparator(int m, logic [41:0] line, logic [41:0] mask, logic [31:0] cfg_value);
    write(reg_dbg_cmp(m, CMP_ADDR_LO), line[31:0]);
    write(reg_dbg_cmp(m, CMP_ADDR_HI), 32'(line[41:32]));
    write(reg_dbg_cmp(m, CMP_MASK_LO), mask[31:0]);
    write(reg_dbg_cmp(m, CMP_MASK_HI), 32'(mask[41:32]));
    write(reg_dbg_cmp(m, CMP_CFG), cfg_value);
  endtask

  task automatic set_counter(int c, bit mode, int input_index, logic [31:0] compare);
    write(reg_dbg_cnt_cfg(c), 32'(mode) | (32'(input_index) << 4));
    write(reg_dbg_cnt_cmp(c), compare);
  endtask

  // Disarm and zero every branch, so that a new program starts clean.
  task automatic clear_program();
    write(REG_DBG_TRIG_CTRL, 32'h0);
    for (int s = 0; s < `GHA_DBG_STATES; s++) begin
      for (int b = 0; b < `GHA_DBG_BRANCHES; b++) write(reg_dbg_branch(s, b), 32'h0);
    end
  endtask

  task automatic arm();
    write(REG_DBG_TRIG_STATUS, 32'h300);
    write(REG_DBG_TRIG_CTRL, 32'h1);
  endtask

  // The example of the specification: an Event1 followed by the fifth
  // Event2 within ten cycles, on inputs `first` and `second`. As a checker
  // the hit branch takes no action and the missed window fails.
  task automatic program_example(int first, int second, bit as_checker);
    clear_program();
    set_counter(0, 0, 0, 32'd9);
    set_counter(1, 1, second, 32'd4);
    write(reg_dbg_branch(0, 0), dbg_branch_value(8'(1 << first), 8'h0, 1, 2'b11, 2'b00, 0, 0));
    write(reg_dbg_branch(1, 0), dbg_branch_value(8'(1 << second) | 8'h20, 8'h0, 0, 2'b00, 2'b00, !as_checker, 0));
    write(reg_dbg_branch(1, 1), dbg_branch_value(8'h10, 8'h0, 0, 2'b00, 2'b00, 0, as_checker));
    write(reg_dbg_branch(1, 2), dbg_branch_value(8'h00, 8'h0, 1, 2'b00, 2'b11, 0, 0));
  endtask

  // directed requests

  int pattern_serial;

  // ReadShared requests at the given cycle offsets, at most one a cycle,
  // each on a fresh line whose bits 41:36 are its tag. The mesh must run
  // at a fixed latency. Returns the cycle in which each was on the port.
  task automatic send_pattern(int offsets[$], logic [5:0] tags[$], output longint seen[$]);
    line_t lines[$];
    longint from;
    int index;
    from  = now();
    index = 0;
    for (int offset = 0; offset <= offsets[offsets.size()-1]; offset++) begin
      while (index < offsets.size() && offsets[index] == offset) begin
        line_t line;
        int cache;
        line  = {tags[index], 36'(pattern_serial)};
        cache = pattern_serial % cfg.n_req;
        pattern_serial++;
        lines.push_back(line);
        if (!caches[cache].load(line)) tb_error($sformatf("cache %0d refused a directed load", cache));
        index++;
      end
      @(tick);
    end
    wait_cycles(cfg.lat_max + 8);
    seen.delete();
    foreach (lines[i]) begin
      longint found;
      found = -1;
      for (longint when = from; when < dbg_samples.size() && found < 0; when++) begin
        logic [63:0] lane;
        lane = dbg_samples[when].group[`GHA_PRB_REQ_IN];
        if (lane[`GHA_LANE_VALID] && lane[`GHA_LANE_LINE] == lines[i]) found = when;
      end
      if (found < 0) tb_error($sformatf("directed request on line %h never reached the port", lines[i]));
      seen.push_back(found);
    end
  endtask

  // One run of the specification's example program, set up by
  // program_example: arm, capture in circular mode with qualifier `qual`,
  // send the pattern, then stop, read back and replay the capture.
  // Returns DBG_TRIG_STATUS as read before the stop, the entries, and the
  // port cycle of each request.
  task automatic run_example(string name, int offsets[$], logic [5:0] tags[$], logic [3:0] qual,
                             output longint seen[$], output logic [31:0] engine, output dbg_entry_t entries[$]);
    longint first;
    logic [31:0] status;
    begin_stretch(first);
    arm();
    start_trace(1, 0, qual, 0);
    wait_cycles(4);
    send_pattern(offsets, tags, seen);
    foreach (seen[i]) begin
      if (seen[i] - seen[0] != offsets[i] - offsets[0]) begin
        tb_error($sformatf("%s: request %0d reached the port at offset %0d, not %0d", name, i, seen[i] - seen[0],
                           offsets[i] - offsets[0]));
      end
    end
    wait_idle();
    wait_cycles(20);

    read(REG_DBG_TRIG_STATUS, engine);
    read(REG_DBG_TRACE_STATUS, status);
    if (!status[2]) begin
      stop_trace();
      wait_cycles(DBG_STOP_LATENCY + 4);
    end
    read_trace(entries, status);
    check_run(name, first, 1, entries, status);
  endtask

  // Event1 and Event2 of the example are comparator matches on ReadShared
  // requests, told apart by line address bits 41:36.
  localparam logic [5:0] EXAMPLE_EVENT1 = 6'h31;
  localparam logic [5:0] EXAMPLE_EVENT2 = 6'h32;

  function automatic dbg_example example_case(string name, int offsets[$], logic [5:0] tags[$], bit expect_hit);
    dbg_example value;
    value = new(name, offsets, tags, expect_hit);
    return value;
  endfunction

  // Event1 at offset 0 and five Event2, the fifth at offset `last`
  function automatic dbg_example example_hit_case(int last);
    int offsets[$];
    logic [5:0] tags[$];
    offsets.push_back(0);
    tags.push_back(EXAMPLE_EVENT1);
    for (int i = 1; i <= 4; i++) begin
      offsets.push_back(i * (last - 1) / 4);
      tags.push_back(EXAMPLE_EVENT2);
    end
    offsets.push_back(last);
    tags.push_back(EXAMPLE_EVENT2);
    return example_case($sformatf("fifth Event2 at t + %0d", last), offsets, tags, 1);
  endfunction

  // Every case of the example program, as a trigger or as a checker, with
  // the trace qualified by `qual`. A fifth Event2 needs five samples after
  // Event1, so t + 5 is the first cycle that can hit.
  task automatic run_example_cases(bit as_checker, logic [3:0] qual, output dbg_example cases[$]);
    logic [5:0] one = EXAMPLE_EVENT1;
    logic [5:0] two = EXAMPLE_EVENT2;
    set_lane(0, `GHA_PRB_REQ_IN);
    set_comparator(0, {one, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(`GHA_REQ_READ_SHARED, 4'hF, 4'h0, 4'h0, 0));
    set_comparator(1, {two, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(`GHA_REQ_READ_SHARED, 4'hF, 4'h0, 4'h0, 0));
    program_example(0, 1, as_checker);

    cases.delete();
    for (int last = 5; last <= 10; last++) cases.push_back(example_hit_case(last));
    cases.push_back(example_case("only four Event2", '{0, 2, 4, 6, 8}, '{one, two, two, two, two}, 0));
    cases.push_back(example_case("four Event2 ending at t + 10", '{0, 7, 8, 9, 10}, '{one, two, two, two, two}, 0));
    cases.push_back(example_case("fifth Event2 at t + 11", '{0, 1, 2, 3, 4, 11}, '{one, two, two, two, two, two}, 0));
    cases.push_back(example_case("Event1 again, fifth Event2 late for the first", '{0, 4, 8, 9, 10, 11, 12},
                                 '{one, one, two, two, two, two, two}, 0));
    cases.push_back(example_case("Event1 again, fifth Event2 in the first window", '{0, 1, 2, 3, 4, 5, 6},
                                 '{one, two, two, two, one, two, two}, 1));
    foreach (cases[i]) begin
      run_example(cases[i].name, cases[i].offsets, cases[i].tags, qual, cases[i].seen, cases[i].engine,
                  cases[i].entries);
    end
    write(REG_DBG_TRIG_CTRL, 32'h0);
  endtask

  // Read so that the access phase begins in cycle `when`, which must be at
  // least 3 cycles ahead.
  task automatic read_at(logic [11:0] addr, longint when, output logic [31:0] value);
    bit slverr;
    longint seen_at;
    if (now() > when - 3) tb_error($sformatf("read of %h for cycle %0d asked for in cycle %0d", addr, when, now()));
    while (now() < when - 3) @(sampled);
    read_checked(addr, value, slverr, seen_at);
    if (seen_at != when) tb_error($sformatf("read of %h for cycle %0d saw cycle %0d", addr, when, seen_at));
  endtask

  // A program that triggers `cycles` samples after arming and then parks
  // in state 1: counter 0 counts cycles in state 0 until it hits.
  task automatic program_delay(int cycles);
    clear_program();
    set_counter(0, 0, 0, 32'(cycles - 1));
    write(reg_dbg_branch(0, 0), dbg_branch_value(8'h10, 8'h0, 1, 2'b00, 2'b00, 1, 0));
    write(reg_dbg_branch(0, 1), dbg_branch_value(8'h00, 8'h0, 0, 2'b00, 2'b01, 0, 0));
  endtask

  // trace


  task automatic start_trace(bit circular, int lane, logic [3:0] qual, int post);
    write(REG_DBG_TRACE_CTRL, 32'(circular) | (32'(lane) << 1) | (32'(qual) << 4));
    write(REG_DBG_TRACE_POST, 32'(post));
    write(REG_DBG_TRACE_CMD, 32'h1);
  endtask

  task automatic stop_trace();
    write(REG_DBG_TRACE_CMD, 32'h2);
  endtask

  task automatic wait_trace_done(int limit, output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      read(REG_DBG_TRACE_STATUS, status);
      polls++;
    end while (!status[2] && polls * 4 < limit);
    if (!status[2]) tb_error($sformatf("trace capture not done within %0d cycles, status %h", limit, status));
  endtask

  // Read the whole capture, oldest entry first, four reads an entry.
  longint status_seen;

  task automatic read_trace(output dbg_entry_t entries[$], output logic [31:0] status);
    int oldest;
    int total;
    bit slverr;
    bit traffic_was_on;
    // random traffic pauses during the 8,192 reads, which keeps runs short
    traffic_was_on = traffic_on;
    traffic_on = 0;
    entries.delete();
    read_checked(REG_DBG_TRACE_STATUS, status, slverr, status_seen);
    oldest = status[3] ? int'(status[26:16]) : 0;
    total  = status[3] ? DBG_DEPTH : int'(status[26:16]);
    write(REG_DBG_TRACE_RD_PTR, 32'(oldest));
    for (int i = 0; i < total; i++) begin
      dbg_entry_t entry;
      for (int w = 0; w < 4; w++) begin
        logic [31:0] word;
        read(reg_dbg_rd_data(w), word);
        entry.bits[32*w+:32] = word;
      end
      entry.when = longint'(entry.bits[95:64]);
      entries.push_back(entry);
    end
    traffic_on = traffic_was_on;
  endtask

  // A stretch of a test that the model checks: the engine disarmed, any
  // capture stopped, and the status bits cleared. Returns its first cycle.
  task automatic begin_stretch(output longint first);
    write(REG_DBG_TRIG_CTRL, 32'h0);
    stop_trace();
    wait_cycles(DBG_STOP_LATENCY + 4);
    write(REG_DBG_TRIG_STATUS, 32'h300);
    wait_cycles(DBG_ENGINE_VIEW + 2);
    first = now();
  endtask

  // Replay the stretch from `first` and compare the engine reads since,
  // and the capture just read back when `with_trace`.
  task automatic check_run(string what, longint first, bit with_trace, const ref dbg_entry_t entries[$],
                           input logic [31:0] status);
    dbg_replay_t replay;
    string notes[$];
    int mismatches;
    dbg_replay(first, now(), replay);
    mismatches = 0;
    if (with_trace) mismatches += dbg_check_capture(replay, entries, status, status_seen, notes);
    mismatches += dbg_check_engine_reads(replay, first, notes);
    if (mismatches == 0) begin
      note($sformatf(
           "%s: %0d trace entries and %0d engine reads match the model", what, entries.size(), count_reads(first)));
    end else begin
      tb_error($sformatf("%s: %0d differences from the model", what, mismatches));
      foreach (notes[i]) tb_error($sformatf("%s: %s", what, notes[i]));
      $display("%s: the program", what);
      foreach (dbg_model.regs[addr]) if (dbg_model.regs[addr] != 0) $display("  %h = %h", addr, dbg_model.regs[addr]);
    end
  endtask

  function automatic int count_reads(longint first);
    int total;
    total = 0;
    foreach (dbg_engine_reads[i]) if (dbg_engine_reads[i].when >= first) total++;
    return total;
  endfunction

endmodule
