// Reference model of the debug unit: probe lanes, comparators, trigger engine and trace

  // debug registers
  localparam logic [11:0] REG_DBG_INFO = 12'h800;
  localparam logic [11:0] REG_DBG_TRIG_CTRL = 12'h820;
  localparam logic [11:0] REG_DBG_TRIG_STATUS = 12'h824;
  localparam logic [11:0] REG_DBG_TRIG_EVT = 12'h828;
  localparam logic [11:0] REG_DBG_TRACE_CTRL = 12'h980;
  localparam logic [11:0] REG_DBG_TRACE_POST = 12'h984;
  localparam logic [11:0] REG_DBG_TRACE_CMD = 12'h988;
  localparam logic [11:0] REG_DBG_TRACE_STATUS = 12'h98C;
  localparam logic [11:0] REG_DBG_TRACE_RD_PTR = 12'h990;

  localparam logic [31:0] DBG_INFO_VALUE = 32'h0806_4800;
  localparam int DBG_DEPTH = 2048;
  localparam int DBG_STOP_LATENCY = 6;

  // interrupt bits of the debug unit
  localparam int INT_TRIGGER = 4;
  localparam int INT_CHECKER_FAIL = 5;
  localparam int INT_TRACE_DONE = 6;

  function automatic logic [11:0] reg_dbg_lane_sel(int lane);
    return 12'h810 + 12'(4 * lane);
  endfunction

  function automatic logic [11:0] reg_dbg_cnt_cfg(int counter);
    return 12'h840 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] reg_dbg_cnt_cmp(int counter);
    return 12'h844 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] reg_dbg_cnt_val(int counter);
    return 12'h848 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] reg_dbg_branch(int state, int branch);
    return 12'h880 + 12'(16 * state + 4 * branch);
  endfunction

  function automatic logic [11:0] reg_dbg_cmp(int comparator, int word);
    return 12'h900 + 12'(32 * comparator + 4 * word);
  endfunction

  function automatic logic [11:0] reg_dbg_rd_data(int word);
    return 12'h9A0 + 12'(4 * word);
  endfunction

  // comparator register words
  localparam int CMP_ADDR_LO = 0;
  localparam int CMP_ADDR_HI = 1;
  localparam int CMP_MASK_LO = 2;
  localparam int CMP_MASK_HI = 3;
  localparam int CMP_CFG = 4;

  // branch fields
  function automatic logic [31:0] dbg_branch_value(logic [7:0] mask, logic [7:0] invert, int next, logic [1:0] cnt_rst,
                                                   logic [1:0] cnt_en, bit trigger, bit fail);
    return {1'b1, 6'b0, fail, trigger, cnt_en, cnt_rst, 3'(next), invert, mask};
  endfunction

  function automatic logic [31:0] dbg_cmp_cfg_value(logic [3:0] opcode, logic [3:0] op_mask, logic [3:0] node,
                                                    logic [3:0] node_mask, int lane);
    return {14'b0, 2'(lane), node_mask, node, op_mask, opcode};
  endfunction

  // Writable bits of every read-write register in the range; the rest of
  // the range is read-only, write-only or unmapped.
  function automatic logic [31:0] dbg_rw_mask(logic [11:0] addr);
    if (addr >= 12'h810 && addr <= 12'h81C) return 32'h0000_000F;
    if (addr == REG_DBG_TRIG_CTRL) return 32'h0000_0001;
    if (addr == REG_DBG_TRIG_EVT) return 32'h0000_1F1F;
    for (int c = 0; c < 2; c++) begin
      if (addr == reg_dbg_cnt_cfg(c)) return 32'h0000_0071;
      if (addr == reg_dbg_cnt_cmp(c)) return 32'hFFFF_FFFF;
    end
    if (addr >= 12'h880 && addr <= 12'h8FC) return 32'h81FF_FFFF;
    for (int m = 0; m < 4; m++) begin
      if (addr == reg_dbg_cmp(m, CMP_ADDR_LO) || addr == reg_dbg_cmp(m, CMP_MASK_LO)) return 32'hFFFF_FFFF;
      if (addr == reg_dbg_cmp(m, CMP_ADDR_HI) || addr == reg_dbg_cmp(m, CMP_MASK_HI)) return 32'h0000_03FF;
      if (addr == reg_dbg_cmp(m, CMP_CFG)) return 32'h0003_FFFF;
    end
    if (addr == REG_DBG_TRACE_CTRL) return 32'h0000_00F7;
    if (addr == REG_DBG_TRACE_POST) return 32'h0000_07FF;
    if (addr == REG_DBG_TRACE_RD_PTR) return 32'h0000_07FF;
    return 32'h0;
  endfunction

  function automatic bit dbg_mapped(logic [11:0] addr);
    if (addr == REG_DBG_INFO || addr == REG_DBG_TRIG_STATUS || addr == REG_DBG_TRACE_CMD) return 1;
    if (addr == REG_DBG_TRACE_STATUS) return 1;
    for (int c = 0; c < 2; c++) if (addr == reg_dbg_cnt_val(c)) return 1;
    for (int w = 0; w < 4; w++) if (addr == reg_dbg_rd_data(w)) return 1;
    return dbg_rw_mask(addr) != 0;
  endfunction

  // Port side of the probe groups, one sample a cycle. Groups 11 to 15 are
  // internal and have no port view, so the tests never choose them.
  localparam int DBG_PORT_GROUPS = 11;

  typedef struct packed {
    logic [DBG_PORT_GROUPS-1:0][63:0] group;
    logic [31:0] events;
    logic irq;
  } dbg_sample_t;

  // samples by cycle since reset (cycle 0 is the first edge with reset released)
  dbg_sample_t dbg_samples[$];

  function automatic bit dbg_have_sample(longint when);
    return when >= 0 && when < dbg_samples.size();
  endfunction

  function automatic logic [63:0] dbg_header(bit valid, logic [3:0] opcode, logic [3:0] node, logic [6:0] htid,
                                             logic [41:0] line, logic [5:0] extra);
    if (!valid) return 64'h0;
    return {extra, line, htid, node, opcode, 1'b1};
  endfunction

  // One sample through the engine and the trace
  typedef struct packed {
    logic [2:0] state_before;
    logic [2:0] state;
    logic [3:0] cmp;
    logic [1:0] hit;
    logic [1:0] evt;
    logic trigger;
    logic fail;
    logic [31:0] count0;
    logic [31:0] count1;
    logic triggered;
    logic failed;
    logic [31:0] trace_status;
  } dbg_step_t;

  // Control writes by the sample they first apply to. A write of ARM or
  // START completing in cycle c applies from the sample of cycle c + 1,
  // STOP ends the capture after the sample of cycle c, and a W1C clear of
  // the engine status meets the sample that the engine handles in cycle
  // c + 1, which is c - 3.
  localparam int DBG_CTRL_ARM = 0;
  localparam int DBG_CTRL_CLEAR = 1;
  localparam int DBG_CTRL_START = 2;
  localparam int DBG_CTRL_STOP = 3;

  typedef struct {
    longint when;
    int kind;
    logic [31:0] value;
  } dbg_ctrl_t;

  dbg_ctrl_t dbg_ctrl_log[$];

  // cycles from a sample to the register view of its result
  localparam int DBG_ENGINE_VIEW = 5;
  localparam int DBG_TRACE_VIEW = DBG_STOP_LATENCY;

  // a trace entry as read back, with its cycle tag widened
  typedef struct {
    logic [127:0] bits;
    longint when;
  } dbg_entry_t;

  // One run of the specification's example program: its requests and the
  // outcome the example table gives, then what the run produced.
  class dbg_example;
    string name;
    int offsets[$];
    logic [5:0] tags[$];
    bit expect_hit;
    longint seen[$];
    logic [31:0] engine;
    dbg_entry_t entries[$];

    function new(string name, int offsets[$], logic [5:0] tags[$], bit expect_hit);
      this.name = name;
      this.offsets = offsets;
      this.tags = tags;
      this.expect_hit = expect_hit;
    endfunction
  endclass

  class gha_tb_dbg_model;

    // read-write registers of the range, by offset
    logic [31:0] regs[int];

    // engine
    bit armed;
    logic [2:0] state;
    logic [31:0] count[2];
    bit triggered;
    bit failed;

    // trace
    bit running;
    bit done;
    bit wrapped;
    bit trigger_stored;
    int write_pointer;
    int stored;
    int after_trigger;
    longint last_sample;
    logic [127:0] buffer[DBG_DEPTH];

    function new();
      reset_regs();
      reset_state();
    endfunction

    function void reset_regs();
      regs.delete();
      for (int addr = 'h800; addr < 'h1000; addr += 4) begin
        if (dbg_rw_mask(12'(addr)) != 0) regs[addr] = 32'h0;
      end
    endfunction

    function void reset_state();
      armed = 0;
      state = 0;
      count[0] = 0;
      count[1] = 0;
      triggered = 0;
      failed = 0;
      running = 0;
      done = 0;
      wrapped = 0;
      trigger_stored = 0;
      write_pointer = 0;
      stored = 0;
      after_trigger = 0;
      last_sample = -1;
      for (int i = 0; i < DBG_DEPTH; i++) buffer[i] = 'x;
    endfunction

    // PSTRB merge into the writable bits
    function void write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
      logic [31:0] bytes;
      if (!regs.exists(int'(addr))) return;
      bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      regs[int'(addr)] = ((regs[int'(addr)] & ~bytes) | (data & bytes)) & dbg_rw_mask(addr);
    endfunction

    function logic [31:0] reg_value(logic [11:0] addr);
      return regs.exists(int'(addr)) ? regs[int'(addr)] : 32'h0;
    endfunction

    function logic [3:0] lane_group(int lane);
      return reg_value(reg_dbg_lane_sel(lane)) [3:0];
    endfunction

    function logic [63:0] lane_value(dbg_sample_t sample, int lane);
      int group;
      group = int'(lane_group(lane));
      if (group >= DBG_PORT_GROUPS) return 64'hx;
      return sample.group[group];
    endfunction

    function bit compare(logic [63:0] lanes[4], int m);
      logic [31:0] cfg;
      logic [63:0] lane;
      logic [41:0] line;
      logic [41:0] mask;
      cfg  = reg_value(reg_dbg_cmp(m, CMP_CFG));
      lane = lanes[cfg[17:16]];
      line = {reg_value(reg_dbg_cmp(m, CMP_ADDR_HI)) [9:0], reg_value(reg_dbg_cmp(m, CMP_ADDR_LO))};
      mask = {reg_value(reg_dbg_cmp(m, CMP_MASK_HI)) [9:0], reg_value(reg_dbg_cmp(m, CMP_MASK_LO))};
      if (lane[`GHA_LANE_VALID] !== 1'b1) return 0;
      if (((lane[`GHA_LANE_LINE] ^ line) & mask) != 0) return 0;
      if (((lane[`GHA_LANE_OPCODE] ^ cfg[3:0]) & cfg[7:4]) != 0) return 0;
      if (((lane[`GHA_LANE_NODE] ^ cfg[11:8]) & cfg[15:12]) != 0) return 0;
      return 1;
    endfunction

    function logic [31:0] trace_status();
      return {5'h0, 11'(write_pointer), 12'h0, wrapped, done, trigger_stored, running};
    endfunction

    function void end_capture(longint when);
      running = 0;
      done = 1;
      last_sample = when;
    endfunction

    // One sample through the engine, then into the trace.
    function dbg_step_t step(dbg_sample_t sample, longint when, bit stop_here);
      dbg_step_t result;
      logic [63:0] lanes[4];
      logic [7:0] inputs;
      logic [31:0] trace_ctrl;
      logic [3:0] qual;
      bit qualified;
      bit first_trigger;
      int taken;
      for (int k = 0; k < 4; k++) lanes[k] = lane_value(sample, k);
      result = '0;
      for (int m = 0; m < 4; m++) result.cmp[m] = compare(lanes, m);
      for (int c = 0; c < 2; c++) result.hit[c] = count[c] >= reg_value(reg_dbg_cnt_cmp(c));
      result.evt[0] = sample.events[reg_value(REG_DBG_TRIG_EVT) [4:0]];
      result.evt[1] = sample.events[reg_value(REG_DBG_TRIG_EVT) [12:8]];
      inputs = {result.evt, result.hit, result.cmp};
      result.state_before = state;

      // engine
      taken = -1;
      if (armed) begin
        for (int b = 0; b < 4 && taken < 0; b++) begin
          logic [31:0] branch;
          branch = reg_value(reg_dbg_branch(int'(state), b));
          if (branch[31] && ((inputs ^ branch[15:8]) & branch[7:0]) == branch[7:0]) taken = b;
        end
      end
      if (taken >= 0) begin
        logic [31:0] branch;
        branch = reg_value(reg_dbg_branch(int'(state), taken));
        for (int c = 0; c < 2; c++) begin
          logic [31:0] cfg;
          cfg = reg_value(reg_dbg_cnt_cfg(c));
          if (branch[19+c]) count[c] = 0;
          else if (branch[21+c] && (!cfg[0] || inputs[cfg[6:4]]) && count[c] != 32'hFFFF_FFFF) count[c]++;
        end
        state = branch[18:16];
        result.trigger = branch[23];
        result.fail = branch[24];
        if (branch[23]) triggered = 1;
        if (branch[24]) failed = 1;
      end

      // trace
      trace_ctrl = reg_value(REG_DBG_TRACE_CTRL);
      qual = trace_ctrl[7:4];
      qualified = (qual == 0)
            || |(qual & {lanes[3][`GHA_LANE_VALID], lanes[2][`GHA_LANE_VALID], lanes[1][`GHA_LANE_VALID],
                         lanes[0][`GHA_LANE_VALID]});
      if (running) begin
        first_trigger = result.trigger && !trigger_stored;
        if (qualified || first_trigger) begin
          buffer[write_pointer] = {
            20'h0,
            result.evt,
            result.hit,
            result.cmp,
            first_trigger,
            result.state_before,
            when[31:0],
            lanes[trace_ctrl[2:1]]
          };
          write_pointer = (write_pointer + 1) % DBG_DEPTH;
          if (write_pointer == 0) wrapped = 1;
          stored++;
          if (first_trigger) trigger_stored = 1;
          else if (trigger_stored) after_trigger++;
          if (!trace_ctrl[0] && stored == DBG_DEPTH) end_capture(when);
          else if (trace_ctrl[0] && trigger_stored && after_trigger == int'(reg_value(REG_DBG_TRACE_POST))) begin
            end_capture(when);
          end
        end
        if (running && stop_here) end_capture(when);
      end

      result.state = state;
      result.count0 = count[0];
      result.count1 = count[1];
      result.triggered = triggered;
      result.failed = failed;
      result.trace_status = trace_status();
      return result;
    endfunction

    function void apply(dbg_ctrl_t ctrl);
      case (ctrl.kind)
        DBG_CTRL_ARM: begin
          armed = ctrl.value[0];
          if (!armed) begin
            state = 0;
            count[0] = 0;
            count[1] = 0;
          end
        end
        DBG_CTRL_CLEAR: begin
          if (ctrl.value[8]) triggered = 0;
          if (ctrl.value[9]) failed = 0;
        end
        DBG_CTRL_START: begin
          running = 1;
          done = 0;
          wrapped = 0;
          trigger_stored = 0;
          write_pointer = 0;
          stored = 0;
          after_trigger = 0;
        end
        default: ;
      endcase
    endfunction

  endclass

  // The registers as the tests have written them
  gha_tb_dbg_model dbg_model = new();

  // Replay of the port log through a fresh model that holds the registers
  // written so far. A check covers a stretch that starts with the engine
  // disarmed and no capture running, and programmed before it begins.
  typedef struct {
    longint first;
    dbg_step_t steps[$];
    longint start_at[$];
    logic [127:0] buffer[DBG_DEPTH];
  } dbg_replay_t;

  function automatic void dbg_replay(longint first, longint last, output dbg_replay_t replay);
    gha_tb_dbg_model model;
    int next;
    model = new();
    model.regs = dbg_model.regs;
    replay.first = first;
    replay.steps.delete();
    replay.start_at.delete();
    next = 0;
    while (next < dbg_ctrl_log.size() && dbg_ctrl_log[next].when < first) begin
      if (dbg_ctrl_log[next].kind == DBG_CTRL_ARM || dbg_ctrl_log[next].kind == DBG_CTRL_CLEAR) begin
        model.apply(dbg_ctrl_log[next]);
      end
      next++;
    end
    for (longint when = first; when <= last && dbg_have_sample(when); when++) begin
      bit stop_here;
      stop_here = 0;
      while (next < dbg_ctrl_log.size() && dbg_ctrl_log[next].when <= when) begin
        if (dbg_ctrl_log[next].kind == DBG_CTRL_STOP) begin
          stop_here |= dbg_ctrl_log[next].when == when;
        end else begin
          model.apply(dbg_ctrl_log[next]);
          if (dbg_ctrl_log[next].kind == DBG_CTRL_START) replay.start_at.push_back(dbg_ctrl_log[next].when);
        end
        next++;
      end
      replay.steps.push_back(model.step(dbg_samples[when], when, stop_here));
    end
    replay.buffer = model.buffer;
  endfunction

  function automatic bit dbg_replay_has(const ref dbg_replay_t replay, input longint when);
    return when >= replay.first && when - replay.first < replay.steps.size();
  endfunction

  function automatic dbg_step_t dbg_replay_at(const ref dbg_replay_t replay, input longint when);
    int index;
    index = int'(when - replay.first);
    return replay.steps[index];
  endfunction

  // DBG_TRACE_STATUS as a read in cycle `seen` returns it: the storing of
  // the sample of cycle t shows from t + 6, and START from the cycle after
  // its write.
  function automatic logic [31:0] dbg_trace_status_at(const ref dbg_replay_t replay, input longint seen);
    foreach (replay.start_at[i]) begin
      if (replay.start_at[i] <= seen && replay.start_at[i] > seen - DBG_TRACE_VIEW) return 32'h1;
    end
    if (!dbg_replay_has(replay, seen - DBG_TRACE_VIEW)) return 'x;
    return dbg_replay_at(replay, seen - DBG_TRACE_VIEW).trace_status;
  endfunction

  // Compare a capture read back oldest first, and the status read with it
  // in cycle `seen`, with the replay. Returns the mismatches, the first few
  // described in `notes`.
  function automatic int dbg_check_capture(const ref dbg_replay_t replay, const ref dbg_entry_t entries[$],
                                           input logic [31:0] status, input longint seen, ref string notes[$]);
    logic [31:0] expected_status;
    int oldest;
    int total;
    int mismatches;
    mismatches = 0;
    expected_status = dbg_trace_status_at(replay, seen);
    if (status !== expected_status) begin
      mismatches++;
      notes.push_back($sformatf("trace status in cycle %0d: read %h, expected %h", seen, status, expected_status));
    end
    oldest = expected_status[3] ? int'(expected_status[26:16]) : 0;
    total  = expected_status[3] ? DBG_DEPTH : int'(expected_status[26:16]);
    if (entries.size() != total) begin
      mismatches++;
      notes.push_back($sformatf("%0d entries read, the model stored %0d", entries.size(), total));
    end
    for (int i = 0; i < entries.size() && i < total; i++) begin
      logic [127:0] expected;
      expected = replay.buffer[(oldest+i)%DBG_DEPTH];
      if (entries[i].bits !== expected) begin
        mismatches++;
        if (notes.size() < 4) begin
          notes.push_back($sformatf(
                          "entry %0d (tag %0d, port log cycle %0d)\n    expected %h\n    seen     %h",
                          i,
                          entries[i].when,
                          longint'(expected[95:64]),
                          expected,
                          entries[i].bits
                          ));
        end
      end
    end
    return mismatches;
  endfunction

  // reads of the engine status and counters, with the cycle each read saw
  typedef struct {
    longint when;
    logic [11:0] addr;
    logic [31:0] value;
  } dbg_read_t;

  dbg_read_t dbg_engine_reads[$];

  function automatic int dbg_check_engine_reads(const ref dbg_replay_t replay, input longint from, ref string notes[$]);
    int mismatches;
    mismatches = 0;
    foreach (dbg_engine_reads[i]) begin
      dbg_step_t step;
      logic [31:0] expected;
      longint sample;
      sample = dbg_engine_reads[i].when - DBG_ENGINE_VIEW;
      if (dbg_engine_reads[i].when < from || !dbg_replay_has(replay, sample)) continue;
      step = dbg_replay_at(replay, sample);
      case (dbg_engine_reads[i].addr)
        REG_DBG_TRIG_STATUS: expected = {22'h0, step.failed, step.triggered, 5'h0, step.state};
        reg_dbg_cnt_val(0): expected = step.count0;
        default: expected = step.count1;
      endcase
      if (dbg_engine_reads[i].value !== expected) begin
        mismatches++;
        if (notes.size() < 8) begin
          notes.push_back($sformatf(
                          "read of %h in cycle %0d gave %h, the model after the sample of cycle %0d %h",
                          dbg_engine_reads[i].addr,
                          dbg_engine_reads[i].when,
                          dbg_engine_reads[i].value,
                          sample,
                          expected
                          ));
        end
      end
    end
    return mismatches;
  endfunction

  // what a stretch exercised, for the log
  function automatic string dbg_replay_summary(const ref dbg_replay_t replay);
    bit [7:0] states;
    int triggers;
    int fails;
    int moves;
    int matched;
    states = 0;
    triggers = 0;
    fails = 0;
    moves = 0;
    matched = 0;
    foreach (replay.steps[i]) begin
      states[replay.steps[i].state] = 1;
      triggers += replay.steps[i].trigger;
      fails += replay.steps[i].fail;
      moves += replay.steps[i].state != replay.steps[i].state_before;
      matched += replay.steps[i].cmp != 0;
    end
    return $sformatf(
        "states visited %b, state changes %0d, samples with a match %0d, TRIGGER actions %0d, FAIL actions %0d",
        states,
        moves,
        matched,
        triggers,
        fails
    );
  endfunction
