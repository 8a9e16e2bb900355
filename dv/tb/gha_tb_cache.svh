// Private cache model of one requester

  typedef class gha_tb_mesh;
  gha_tb_mesh mesh;

  typedef struct {
    bit is_write_back;
    bit has_data;
    bit answered;
    line_data_t data;
  } evict_buffer_t;

  typedef struct {
    logic [4:0] op;
    line_t line;
    logic [`GHA_TXN_W-1:0] txn;
    longint issued;
    bit is_store;
    bit got_comp;
    bit fwd;
    bit needs_data;
    logic [1:0] beats;
    line_data_t data;
    logic [2:0] grant;
    int ack_cnt;
    int acks;
    logic [`GHA_HTID_W-1:0] htid;
    logic [1:0] err;
    bit poison;
    bit got_dbid;
    line_data_t write_data;
    logic [63:0] write_strobe;
    bit stash_valid;
    logic [3:0] stash_tgt;
  } pending_t;

  // figures of finished requests, for the target tests
  typedef struct {
    int cache;
    logic [4:0] op;
    line_t line;
    longint issued;
    longint done;
    bit fwd;
    bit had_data;
    logic [1:0] err;
    bit poison;
    logic [2:0] grant;
    int ack_cnt;
    bit stale;
  } done_record_t;

  done_record_t done_log[$];
  bit keep_done_log;

  // Domain phases of a requester. A cache starts in PHASE_ONLINE and enters
  // once the home gives it credits.
  typedef enum int {
    PHASE_ONLINE,
    PHASE_FLUSH,
    PHASE_EXIT_SENT,
    PHASE_OFFLINE,
    PHASE_ENTERING
  } dom_phase_t;

  // The home ignores the address of a DomainExit. Each requester sends its
  // own line here, so that two exits never share a line in the port checks.
  localparam line_t EXIT_LINE_BASE = 42'h3ff_ffff_ff00;

  // online requesters as seen on dom_ack and dom_req, set from the pins
  logic [MAX_REQ-1:0] dom_ack_pins;
  logic [MAX_REQ-1:0] dom_req_pins;

  // cycles a DomainExit may take before the test fails
  int exit_limit = 400000;

  class gha_tb_cache;

    int id;
    logic [2:0] state[line_t];
    line_data_t data[line_t];
    evict_buffer_t buffers[line_t];
    pending_t pending[line_t];
    line_t by_txn[int];
    atomic_t atomics[int];
    stash_pull_t stashes[int];
    int next_txn;
    int pending_reads;

    // snoops wait here for their answer delay
    flit_t snoop_queue[$];
    longint snoop_ready[$];
    longint snoop_arrived[$];

    // A SnpResp or CompAck to the home leaves answer_delay_min to
    // answer_delay_max cycles after the message it answers arrived, and
    // never before the answer itself. Both 0 send it at once. Held answers
    // keep their order, so one can wait past its own delay.
    int answer_delay_min;
    int answer_delay_max;
    flit_t answer_queue[$];
    longint answer_ready[$];
    longint answer_base = -1;

    // Stash snoops are answered at once, or after stash_delay cycles for a
    // test of a late target. pull_pct replaces cfg.stash_pull_pct when set.
    flit_t stash_queue[$];
    longint stash_ready[$];
    int stash_delay;
    int pull_pct = -1;
    // byte enables of the next partial writes, random when 0
    logic [63:0] ptl_strobe;

    // flits toward the home, taken by the mesh
    flit_t out_req[$];
    flit_t out_rsp[$];
    flit_t out_dat[$];

    // counters
    int upgrades_converted;
    int stale_write_backs;
    int buffer_answers;
    int error_completions;
    int poisoned_fills;

    // no random traffic of this cache while set
    bit paused;

    // domain exit
    dom_phase_t phase;
    int exit_keep_pct;
    bit exit_early;
    bit exit_keep[line_t];
    logic [`GHA_TXN_W-1:0] exit_txn;
    bit exit_comp;
    logic [1:0] exit_err;
    longint exit_start;
    longint exit_sent;
    longint exit_done;
    int exit_count;
    int lines_at_exit;

    function new(int index);
      id = index;
      reset();
    endfunction

    function void reset();
      state.delete();
      data.delete();
      buffers.delete();
      pending.delete();
      by_txn.delete();
      atomics.delete();
      stashes.delete();
      snoop_queue.delete();
      snoop_ready.delete();
      snoop_arrived.delete();
      answer_queue.delete();
      answer_ready.delete();
      stash_queue.delete();
      stash_ready.delete();
      out_req.delete();
      out_rsp.delete();
      out_dat.delete();
      next_txn = 0;
      pending_reads = 0;
      upgrades_converted = 0;
      stale_write_backs = 0;
      buffer_answers = 0;
      error_completions = 0;
      poisoned_fills = 0;
      paused = 0;
      phase = PHASE_ONLINE;
      exit_keep.delete();
      exit_comp = 0;
      exit_err = '0;
      exit_start = -1;
      exit_sent = -1;
      exit_done = -1;
      exit_count = 0;
      lines_at_exit = 0;
    endfunction

    function string name();
      return $sformatf("cache %0d", id);
    endfunction

    function logic [2:0] get_state(line_t line);
      return state.exists(line) ? state[line] : `GHA_ST_I;
    endfunction

    function void set_state(line_t line, logic [2:0] new_state);
      if (new_state == `GHA_ST_I) begin
        state.delete(line);
        data.delete(line);
      end else begin
        state[line] = new_state;
      end
      set_global_state(id, line, new_state);
    endfunction

    function bit idle();
      return pending.num() == 0 && atomics.num() == 0 && stashes.num() == 0 && snoop_queue.size() == 0
          && stash_queue.size() == 0 && answer_queue.size() == 0 && out_req.size() == 0 && out_rsp.size() == 0 && out_dat.size() == 0;
    endfunction

    // A pulled stash holds back the cache's own requests for its line until
    // the CompAck is sent.
    function bit line_busy(line_t line);
      return pending.exists(line) || buffers.exists(line) || stash_on_line(line);
    endfunction

    function bit stash_on_line(line_t line);
      foreach (stashes[txn]) if (stashes[txn].line == line) return 1;
      return 0;
    endfunction

    function int buffer_count();
      return buffers.num();
    endfunction

    // Issue

    function bit alloc_txn(output logic [`GHA_TXN_W-1:0] txn);
      for (int i = 0; i < 256; i++) begin
        int candidate;
        candidate = (next_txn + i) % 256;
        if (!by_txn.exists(candidate) && !atomics.exists(candidate) && !stashes.exists(candidate)) begin
          txn = candidate[`GHA_TXN_W-1:0];
          next_txn = (candidate + 1) % 256;
          return 1;
        end
      end
      return 0;
    endfunction

    function bit send_request(logic [4:0] op, line_t line, bit is_store, line_data_t write_data, logic [63:0] write_strobe,
                              bit stash_valid = 0, logic [3:0] stash_tgt = 4'h0);
      pending_t p;
      flit_t f;
      logic [`GHA_TXN_W-1:0] txn;
      if (!alloc_txn(txn)) return 0;
      p = '{default: '0};
      p.op = op;
      p.line = line;
      p.txn = txn;
      p.issued = cycle;
      p.is_store = is_store;
      p.write_data = write_data;
      p.write_strobe = write_strobe;
      p.stash_valid = stash_valid;
      p.stash_tgt = stash_tgt;
      p.needs_data = (op == `GHA_REQ_READ_SHARED || op == `GHA_REQ_READ_UNIQUE);
      pending[line] = p;
      by_txn[int'(txn)] = line;
      if (op == `GHA_REQ_READ_SHARED || op == `GHA_REQ_READ_UNIQUE || op == `GHA_REQ_UPGRADE) pending_reads++;
      f = '0;
      f.cls = CLS_REQ;
      f.opcode = op;
      f.src = 4'(id);
      f.txn = txn;
      f.qos = 2'($urandom % 4);
      f.addr = {line, 6'h0};
      f.stash_valid = stash_valid;
      f.stash_tgt = stash_tgt;
      out_req.push_back(f);
      trace(line, $sformatf("%s sends opcode %0d txn %0d%s", name(), op, txn,
                            (stash_valid || is_stash_once(op)) ? $sformatf(" stash to %0d", stash_tgt) : ""));
      stat_requests++;
      return 1;
    endfunction

    function bit has_room();
      return pending.num() < cfg.miss_queue;
    endfunction

    function bit can_issue(line_t line);
      return !line_busy(line) && pending.num() < cfg.miss_queue;
    endfunction

    // Make room for a fill when the cache is at its capacity.
    function bit make_room();
      line_t victims[$];
      if (state.num() + pending_reads + stashes.num() < cfg.capacity) return 1;
      foreach (state[line]) if (!line_busy(line)) victims.push_back(line);
      if (victims.size() == 0) return 0;
      return evict(victims[$urandom % victims.size()], 0);
    endfunction

    function void store_bytes(line_t line);
      int word;
      line_data_t value;
      value = data[line];
      word = $urandom % 8;
      value[word*64+:64] = {$urandom, $urandom};
      data[line] = value;
      image_store(line, value);
      stat_stores++;
    endfunction

    function bit load(line_t line);
      if (phase != PHASE_ONLINE || line_busy(line)) return 0;
      if (state.exists(line)) begin
        check_line_data(line, data[line], $sformatf("%s load", name()));
        stat_loads_checked++;
        return 1;
      end
      if (!can_issue(line) || !make_room()) return 0;
      if (line_busy(line)) return 0;
      return send_request(`GHA_REQ_READ_SHARED, line, 0, '0, '0);
    endfunction

    function bit store(line_t line);
      logic [2:0] current;
      if (phase != PHASE_ONLINE || line_busy(line)) return 0;
      current = get_state(line);
      if (current == `GHA_ST_M || current == `GHA_ST_E) begin
        check_line_data(line, data[line], $sformatf("%s store", name()));
        if (current == `GHA_ST_E) set_state(line, `GHA_ST_M);
        store_bytes(line);
        return 1;
      end
      if (!can_issue(line)) return 0;
      if (current == `GHA_ST_S || current == `GHA_ST_O) return send_request(`GHA_REQ_UPGRADE, line, 1, '0, '0);
      if (!make_room() || line_busy(line)) return 0;
      return send_request(`GHA_REQ_READ_UNIQUE, line, 1, '0, '0);
    endfunction

    // Evict a valid line: S may go silently, E with Evict, M and O with WriteBack.
    function bit evict(line_t line, bit force_noisy);
      logic [2:0] current;
      evict_buffer_t buffer;
      current = get_state(line);
      if (current == `GHA_ST_I || line_busy(line)) return 0;
      if (phase != PHASE_ONLINE && phase != PHASE_FLUSH) return 0;
      if (current == `GHA_ST_S && !force_noisy && chance(cfg.pct_silent_drop)) begin
        set_state(line, `GHA_ST_I);
        return 1;
      end
      if (pending.num() >= cfg.miss_queue + cfg.evict_buffers) return 0;
      buffer.is_write_back = (current == `GHA_ST_M || current == `GHA_ST_O);
      buffer.has_data = (current != `GHA_ST_S);
      buffer.answered = 0;
      buffer.data = data[line];
      if (!send_request(buffer.is_write_back ? `GHA_REQ_WRITE_BACK : `GHA_REQ_EVICT, line, 0, '0, '0)) return 0;
      buffers[line] = buffer;
      set_state(line, `GHA_ST_I);
      return 1;
    endfunction

    // I/O write of a line this cache does not hold, with or without a stash
    function bit write_unique(line_t line, bit full, bit stash_valid = 0, logic [3:0] stash_tgt = 4'h0);
      logic [63:0] strobe;
      if (phase != PHASE_ONLINE) return 0;
      if (get_state(line) != `GHA_ST_I || !can_issue(line)) return 0;
      if (full) begin
        strobe = '1;
      end else begin
        strobe = {$urandom, $urandom};
        if (strobe == '1 || strobe == '0) strobe = 64'h0000_00ff_0f00_f00f;
        if (ptl_strobe != '0) strobe = ptl_strobe;
      end
      void'(image_get(line));
      if (!send_request(full ? `GHA_REQ_WRITE_UNIQUE_FULL : `GHA_REQ_WRITE_UNIQUE_PTL, line, 0,
                        random_line_data(), strobe, stash_valid, stash_tgt)) return 0;
      if (stash_valid) begin
        stash_writes[line].push_back('{writer: id, data: pending[line].write_data, strobe: strobe, applied: 0});
      end
      return 1;
    endfunction

    // StashOnceShared or StashOnceUnique: dataless, whatever this cache holds of the line
    function bit stash_once(line_t line, bit unique_stash, logic [3:0] stash_tgt, bit stash_valid = 1);
      if (phase != PHASE_ONLINE || !can_issue(line)) return 0;
      return send_request(unique_stash ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, line, 0, '0, '0, stash_valid,
                          stash_tgt);
    endfunction

    function bit clean(line_t line, bit invalidate);
      if (phase != PHASE_ONLINE) return 0;
      if (get_state(line) != `GHA_ST_I || !can_issue(line)) return 0;
      return send_request(invalidate ? `GHA_REQ_CLEAN_INVALID : `GHA_REQ_CLEAN_SHARED, line, 0, '0, '0);
    endfunction

    // A request the cache state does not call for, to provoke the home's
    // protocol error answers.
    function bit raw_request(logic [4:0] op, line_t line);
      if (phase != PHASE_ONLINE || line_busy(line)) return 0;
      return send_request(op, line, 0, '0, '0);
    endfunction

    // Write back or evict every owned line, for the final flush.
    function bit flush_step();
      bit all_done;
      all_done = 1;
      foreach (state[line]) begin
        if (state[line] != `GHA_ST_S) begin
          all_done = 0;
          if (!line_busy(line)) void'(evict(line, 1));
        end
      end
      return all_done;
    endfunction

    // Messages to the home and to other caches

    function void send_rsp_home(logic [2:0] opcode, logic [`GHA_HTID_W-1:0] htid, logic [2:0] kept,
                                bit with_data, bit pass_dirty, bit from_buf);
      flit_t f;
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = {1'b0, opcode};
      f.src = 4'(id);
      f.htid = htid;
      f.state = kept;
      f.with_data = with_data;
      f.pass_dirty = pass_dirty;
      f.from_buf = from_buf;
      if (answer_queue.size() > 0 || (answer_delay_max > 0
          && (opcode == `GHA_RSP_SNP_RESP || opcode == `GHA_RSP_COMP_ACK))) begin
        longint ready;
        ready = (answer_base >= 0 ? answer_base : longint'(cycle)) + rand_range(answer_delay_min, answer_delay_max);
        if (ready < longint'(cycle)) ready = cycle;
        if (answer_ready.size() > 0 && answer_ready[$] > ready) ready = answer_ready[$];
        answer_queue.push_back(f);
        answer_ready.push_back(ready);
        return;
      end
      out_rsp.push_back(f);
    endfunction

    function void send_dat_home(logic [1:0] opcode, logic [`GHA_HTID_W-1:0] htid, line_data_t value, logic [63:0] strobe);
      flit_t f;
      for (int b = 0; b < 2; b++) begin
        f = '0;
        f.cls = CLS_DAT;
        f.opcode = {2'b0, opcode};
        f.src = 4'(id);
        f.htid = htid;
        f.beat = b[0];
        f.data = value[b*256+:256];
        f.be = strobe[b*32+:32];
        out_dat.push_back(f);
      end
    endfunction

    function void send_fwd_data(flit_t snoop, line_data_t value, logic [2:0] grant);
      flit_t f;
      for (int b = 0; b < 2; b++) begin
        f = '0;
        f.cls = CLS_DAT;
        f.opcode = {2'b0, `GHA_DAT_FWD_DATA};
        f.src = 4'(id);
        f.tgt = snoop.fwd_id;
        f.txn = snoop.fwd_txn;
        f.htid = snoop.htid;
        f.state = grant;
        f.beat = b[0];
        f.data = value[b*256+:256];
        mesh.send_direct(f);
      end
    endfunction

    function void send_inv_ack(flit_t snoop);
      flit_t f;
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = {1'b0, `GHA_RSP_INV_ACK};
      f.src = 4'(id);
      f.tgt = snoop.fwd_id;
      f.txn = snoop.fwd_txn;
      f.htid = snoop.htid;
      mesh.send_direct(f);
    endfunction

    // Snoops

    function void receive_snoop(flit_t f);
      longint ready;
      line_t line;

      // the home serves nothing else of the line until the CompAck
      line = f.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
      if (stash_on_line(line)) begin
        tb_error($sformatf("%s got snoop opcode %0d (tracker %0d) of line %h between its pull and its CompAck", name(),
                           f.opcode, f.htid, line));
      end
      if (is_stash_snoop(f.opcode)) begin
        if (stash_delay == 0) begin
          answer_snoop(f);
        end else begin
          stash_queue.push_back(f);
          stash_ready.push_back(cycle + longint'(stash_delay));
        end
        return;
      end
      ready = cycle + rand_range(cfg.snp_delay_min, cfg.snp_delay_max);
      if (snoop_ready.size() > 0 && snoop_ready[$] > ready) ready = snoop_ready[$];
      snoop_queue.push_back(f);
      snoop_ready.push_back(ready);
      snoop_arrived.push_back(cycle);
    endfunction

    function void answer_snoop(flit_t s);
      line_t line;
      logic [2:0] current;
      bit from_buffer;
      bit dirty;
      logic [2:0] grant;
      line = s.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
      current = get_state(line);
      from_buffer = (current == `GHA_ST_I) && buffers.exists(line) && !buffers[line].answered;
      if (s.ack_to_req && s.opcode != `GHA_SNP_INV) begin
        tb_error($sformatf("%s got snoop opcode %0d for line %h with acks to the requester", name(), s.opcode, line));
      end
      if (from_buffer) buffer_answers++;
      trace(line, $sformatf("%s answers snoop opcode %0d in %s%s", name(), s.opcode, state_name(current),
                            from_buffer ? " from its buffer" : ""));
      case (s.opcode)
        `GHA_SNP_FWD_SHARED, `GHA_SNP_FWD_UNIQUE: begin
          bit unique_fwd;
          unique_fwd = (s.opcode == `GHA_SNP_FWD_UNIQUE);
          if (s.fwd_id == id) tb_error($sformatf("%s got a forward of line %h to itself", name(), line));
          if (is_owner_state(current)) begin
            check_line_data(line, data[line], $sformatf("%s forward", name()));
            if (unique_fwd) begin
              grant = (current == `GHA_ST_E) ? `GHA_ST_E : `GHA_ST_M;
              send_fwd_data(s, data[line], grant);
              set_state(line, `GHA_ST_I);
              send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, 0, grant == `GHA_ST_M, 0);
            end else begin
              send_fwd_data(s, data[line], `GHA_ST_S);
              set_state(line, `GHA_ST_O);
              send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_O, 0, 0, 0);
            end
          end else if (from_buffer && buffers[line].has_data) begin
            bit dirty_buffer;
            dirty_buffer = buffers[line].is_write_back;
            if (unique_fwd) grant = dirty_buffer ? `GHA_ST_M : `GHA_ST_E;
            else grant = dirty_buffer ? `GHA_ST_O : `GHA_ST_S;
            check_line_data(line, buffers[line].data, $sformatf("%s forward from its buffer", name()));
            send_fwd_data(s, buffers[line].data, grant);
            buffers[line].answered = 1;
            send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, 0, dirty_buffer, 1);
          end else begin
            tb_error($sformatf("%s got a forward of line %h in state %s with no buffer to answer it",
                               name(), line, state_name(current)));
            send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, 0, 0, from_buffer);
          end
        end
        `GHA_SNP_INV: begin
          if (current != `GHA_ST_I) set_state(line, `GHA_ST_I);
          if (from_buffer) buffers[line].answered = 1;
          if (s.ack_to_req) send_inv_ack(s);
          else send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, 0, 0, from_buffer);
        end
        `GHA_SNP_CLEAN_INV: begin
          line_data_t value;
          dirty = 0;
          if (current == `GHA_ST_M || current == `GHA_ST_O) begin
            dirty = 1;
            value = data[line];
          end else if (from_buffer && buffers[line].is_write_back) begin
            dirty = 1;
            value = buffers[line].data;
          end
          if (dirty) check_line_data(line, value, $sformatf("%s SnpRespData", name()));
          if (current != `GHA_ST_I) set_state(line, `GHA_ST_I);
          if (from_buffer) buffers[line].answered = 1;
          send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, dirty, dirty, from_buffer);
          if (dirty) send_dat_home(`GHA_DAT_SNP_RESP_DATA, s.htid, value, '0);
        end
        `GHA_SNP_CLEAN_SHARED: begin
          line_data_t value;
          logic [2:0] kept;
          dirty = 0;
          kept = `GHA_ST_I;
          if (current == `GHA_ST_M || current == `GHA_ST_O) begin
            dirty = 1;
            value = data[line];
          end else if (from_buffer && buffers[line].is_write_back) begin
            dirty = 1;
            value = buffers[line].data;
          end
          if (dirty) check_line_data(line, value, $sformatf("%s SnpRespData", name()));
          if (current != `GHA_ST_I) begin
            set_state(line, `GHA_ST_S);
            kept = `GHA_ST_S;
          end
          if (from_buffer) buffers[line].answered = 1;
          send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, kept, dirty, dirty, from_buffer);
          if (dirty) send_dat_home(`GHA_DAT_SNP_RESP_DATA, s.htid, value, '0);
        end
        `GHA_SNP_STASH_UNIQUE, `GHA_SNP_STASH_SHARED: answer_stash(s, line, current);
        default: tb_error($sformatf("%s got snoop opcode %0d", name(), s.opcode));
      endcase
    endfunction

    // Stash target

    // Rule 8: pull only with no copy, no own request of the line outstanding
    // and a free buffer. Rule 9: decline while leaving the domain.
    function bit may_pull(line_t line, logic [2:0] current);
      if (phase != PHASE_ONLINE) return 0;
      if (current != `GHA_ST_I || buffers.exists(line)) return 0;
      if (pending.exists(line) || atomic_on_line(line) || stash_on_line(line)) return 0;
      if (stashes.num() >= cfg.stash_buffers) return 0;
      if (state.num() + pending_reads + stashes.num() >= cfg.capacity) return 0;
      return chance(pull_pct >= 0 ? pull_pct : cfg.stash_pull_pct);
    endfunction

    function void log_answer(flit_t s, line_t line, bit pulled);
      stash_answer_t a;
      a = '{default: '0};
      a.cache = id;
      a.line = line;
      a.htid = s.htid;
      a.snoop = s.opcode[2:0];
      a.pulled = pulled;
      a.answered = cycle;
      a.filled = -1;
      stash_answer_log.push_back(a);
    endfunction

    function void answer_stash(flit_t s, line_t line, logic [2:0] current);
      flit_t f;
      logic [`GHA_TXN_W-1:0] txn;
      stash_pull_t st;
      if (current != `GHA_ST_I) begin
        tb_error($sformatf("%s got stash snoop opcode %0d for line %h while it holds the line in %s", name(), s.opcode,
                           line, state_name(current)));
      end
      if (!may_pull(line, current) || !alloc_txn(txn)) begin
        trace(line, $sformatf("%s declines the stash of tracker %0d", name(), s.htid));
        send_rsp_home(`GHA_RSP_SNP_RESP, s.htid, `GHA_ST_I, 0, 0, 0);
        log_answer(s, line, 0);
        return;
      end
      log_answer(s, line, 1);
      st = '{default: '0};
      st.line = line;
      st.htid = s.htid;
      st.snoop = s.opcode[2:0];
      st.pulled = cycle;
      stashes[int'(txn)] = st;
      trace(line, $sformatf("%s pulls the stash of tracker %0d with txn %0d", name(), s.htid, txn));
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = 5'(`GHA_RSP_SNP_RESP_PULL);
      f.src = 4'(id);
      f.htid = s.htid;
      f.txn = txn;
      out_rsp.push_back(f);
    endfunction

    // CompData of a pulled stash: grant E for SnpStashUnique, E or S for
    // SnpStashShared, ack_cnt 0, then CompAck as after a read.
    function void stash_fill(flit_t f);
      int key;
      line_t line;
      key = int'(f.txn);
      line = stashes[key].line;
      if (f.htid != stashes[key].htid) begin
        tb_error($sformatf("%s got stash CompData txn %0d with tracker %0d, its stash snoop had %0d", name(), key, f.htid,
                           stashes[key].htid));
      end
      if (stashes[key].beats[f.beat]) begin
        tb_error($sformatf("%s got beat %0d of its stash of line %h twice", name(), f.beat, line));
        return;
      end
      if (f.ack_cnt != 0) tb_error($sformatf("%s got stash CompData of line %h with ack_cnt %0d", name(), line, f.ack_cnt));
      if (!(f.state == `GHA_ST_E || (f.state == `GHA_ST_S && stashes[key].snoop == `GHA_SNP_STASH_SHARED))) begin
        tb_error($sformatf("%s got stash CompData of line %h granting %s after stash snoop opcode %0d", name(), line,
                           state_name(f.state), stashes[key].snoop));
      end
      if (stashes[key].beats != 2'b00 && f.state != stashes[key].grant) begin
        tb_error($sformatf("%s got stash CompData beats of line %h granting %s and %s", name(), line,
                           state_name(stashes[key].grant), state_name(f.state)));
      end
      stashes[key].beats[f.beat] = 1'b1;
      stashes[key].data[f.beat*256+:256] = f.data;
      stashes[key].grant = f.state;
      stashes[key].poison |= f.poison;
      stashes[key].poison_beats[f.beat] = f.poison;
      stashes[key].err_beats[f.beat] = (f.err == `GHA_ERR_DATA);
      if (f.err != `GHA_ERR_OK) stashes[key].err = f.err;
      if (f.err == `GHA_ERR_PROTOCOL) tb_error($sformatf("%s got stash CompData of line %h with err PROTOCOL", name(), line));
      if (stashes[key].beats != 2'b11) return;

      // err DATA on both beats exactly when a beat is poisoned
      if (stashes[key].err_beats != ((stashes[key].poison_beats != 0) ? 2'b11 : 2'b00)) begin
        tb_error($sformatf("%s got stash CompData of line %h with poison %b and err DATA on beats %b", name(), line,
                           stashes[key].poison_beats, stashes[key].err_beats));
      end
      foreach (stash_answer_log[i]) begin
        if (stash_answer_log[i].cache == id && stash_answer_log[i].htid == stashes[key].htid && stash_answer_log[i].pulled
            && stash_answer_log[i].filled < 0) begin
          stash_answer_log[i].grant = stashes[key].grant;
          stash_answer_log[i].poison_beats = stashes[key].poison_beats;
          stash_answer_log[i].err = stashes[key].err;
          stash_answer_log[i].data = stashes[key].data;
          stash_answer_log[i].filled = cycle;
        end
      end

      if (stashes[key].poison || stashes[key].err != `GHA_ERR_OK) begin
        poisoned_fills++;
        unchecked[line] = 1'b1;
      end
      check_stash_data(line, stashes[key].data, $sformatf("%s stash fill", name()));
      data[line] = stashes[key].data;
      set_state(line, stashes[key].grant);
      send_rsp_home(`GHA_RSP_COMP_ACK, stashes[key].htid, `GHA_ST_I, 0, 0, 0);
      stashes.delete(key);
      stash_fills++;
      last_progress = cycle;
    endfunction

    // Responses and data

    function bit find_pending(logic [`GHA_TXN_W-1:0] txn, string what, output line_t line);
      if (exit_live(txn)) begin
        tb_error($sformatf("%s got %s for txn %0d, which is its DomainExit", name(), what, txn));
        return 0;
      end
      if (!by_txn.exists(int'(txn))) begin
        tb_error($sformatf("%s got %s for txn %0d, which it does not wait for", name(), what, txn));
        return 0;
      end
      line = by_txn[int'(txn)];
      trace(line, $sformatf("%s gets %s txn %0d", name(), what, txn));
      return 1;
    endfunction

    function void release_request(line_t line, bit stale = 0);
      done_record_t record;
      if (keep_done_log) begin
        record.grant = pending[line].grant;
        record.ack_cnt = pending[line].ack_cnt;
        record.stale = stale;
        record.cache = id;
        record.op = pending[line].op;
        record.line = line;
        record.issued = pending[line].issued;
        record.done = cycle;
        record.fwd = pending[line].fwd;
        record.had_data = pending[line].beats == 2'b11;
        record.err = pending[line].err;
        record.poison = pending[line].poison;
        done_log.push_back(record);
      end
      if (pending[line].op == `GHA_REQ_READ_SHARED || pending[line].op == `GHA_REQ_READ_UNIQUE
          || pending[line].op == `GHA_REQ_UPGRADE) pending_reads--;
      by_txn.delete(int'(pending[line].txn));
      pending.delete(line);
      stat_completions++;
      last_progress = cycle;
    endfunction

    function void try_complete_read(line_t line);
      pending_t p;
      logic [2:0] current;
      bit data_done;
      p = pending[line];
      data_done = (p.beats == 2'b11);
      if (!p.got_comp) return;
      if (p.needs_data && !data_done) return;
      if (p.acks < p.ack_cnt) return;
      current = get_state(line);

      if (p.err != `GHA_ERR_OK && !data_done && !p.fwd) begin
        // error completion without data: nothing changes in the cache
        error_completions++;
      end else if (data_done) begin
        if (p.poison || p.err != `GHA_ERR_OK) begin
          poisoned_fills++;
          unchecked[line] = 1'b1;
        end
        check_line_data(line, p.data, $sformatf("%s fill (%s)", name(), p.fwd ? "FwdData" : "CompData"));
        case (p.op)
          `GHA_REQ_READ_SHARED: begin
            if (p.grant != `GHA_ST_S && p.grant != `GHA_ST_E && p.grant != `GHA_ST_O) begin
              tb_error($sformatf("%s ReadShared of line %h granted %s", name(), line, state_name(p.grant)));
            end
          end
          default: begin
            if (p.grant != `GHA_ST_E && p.grant != `GHA_ST_M) begin
              tb_error($sformatf("%s %s of line %h granted %s", name(),
                                 p.op == `GHA_REQ_UPGRADE ? "Upgrade" : "ReadUnique", line, state_name(p.grant)));
            end
          end
        endcase
        if (p.op == `GHA_REQ_UPGRADE) upgrades_converted++;
        if (current != `GHA_ST_I) set_state(line, `GHA_ST_I);
        data[line] = p.data;
        set_state(line, p.grant);
      end else begin
        // Upgrade answered without data: the cache must still hold its copy
        if (p.op != `GHA_REQ_UPGRADE) begin
          tb_error($sformatf("%s read of line %h completed without data", name(), line));
        end else if (current != `GHA_ST_S && current != `GHA_ST_O) begin
          tb_error($sformatf("%s Upgrade of line %h got Comp without data, but its copy is %s",
                             name(), line, state_name(current)));
        end else begin
          if (p.grant != `GHA_ST_E && p.grant != `GHA_ST_M) begin
            tb_error($sformatf("%s Upgrade of line %h granted %s", name(), line, state_name(p.grant)));
          end
          check_line_data(line, data[line], $sformatf("%s upgrade", name()));
          set_state(line, `GHA_ST_E);
        end
      end

      if (p.is_store && get_state(line) != `GHA_ST_I) begin
        if (get_state(line) != `GHA_ST_M) set_state(line, `GHA_ST_M);
        store_bytes(line);
      end

      // a read refused with PROTOCOL takes no CompAck
      if (!(p.err == `GHA_ERR_PROTOCOL && !data_done)) send_rsp_home(`GHA_RSP_COMP_ACK, p.htid, `GHA_ST_I, 0, 0, 0);
      release_request(line);
    endfunction

    function void receive_rsp(flit_t f);
      line_t line;
      if (f.opcode[2:0] != `GHA_RSP_INV_ACK && atomics.exists(int'(f.txn))) begin
        atomic_rsp(f);
        return;
      end
      case (f.opcode[2:0])
        `GHA_RSP_INV_ACK: begin
          if (!find_pending(f.txn, "InvAck", line)) return;
          pending[line].acks++;
          if (pending[line].got_comp && pending[line].acks > pending[line].ack_cnt) begin
            tb_error($sformatf("%s got %0d InvAcks for line %h, AckCnt was %0d", name(),
                               pending[line].acks, line, pending[line].ack_cnt));
          end
          try_complete_read(line);
        end
        `GHA_RSP_COMP: begin
          if (exit_live(f.txn)) begin
            exit_completion(f);
            return;
          end
          if (!find_pending(f.txn, "Comp", line)) return;
          pending[line].htid = f.htid;
          case (pending[line].op)
            `GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_UPGRADE: begin
              if (pending[line].got_comp) begin
                tb_error($sformatf("%s got a second completion for line %h", name(), line));
                return;
              end
              pending[line].got_comp = 1;
              pending[line].fwd = f.fwd;
              pending[line].ack_cnt = f.ack_cnt;
              pending[line].err = f.err;
              if (f.fwd) begin
                pending[line].needs_data = 1;
              end else if (f.err != `GHA_ERR_OK) begin
                pending[line].needs_data = 0;
              end else begin
                if (pending[line].op != `GHA_REQ_UPGRADE) begin
                  tb_error($sformatf("%s got Comp without forward for its read of line %h", name(), line));
                end
                pending[line].grant = f.state;
              end
              if (pending[line].acks > pending[line].ack_cnt) begin
                tb_error($sformatf("%s got %0d InvAcks for line %h before Comp with AckCnt %0d", name(),
                                   pending[line].acks, line, pending[line].ack_cnt));
              end
              try_complete_read(line);
            end
            `GHA_REQ_EVICT: begin
              buffers.delete(line);
              release_request(line);
            end
            REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE: begin
              // one Comp in the decision, state I and err OK, whatever becomes of the stash
              if (f.state != `GHA_ST_I || f.err != `GHA_ERR_OK || f.ack_cnt != 0 || f.fwd) begin
                tb_error($sformatf("%s got Comp of its %s of line %h with state %s, err %0d, ack_cnt %0d, fwd %0d", name(),
                                   stash_op_name(pending[line].op, 1), line, state_name(f.state), f.err, f.ack_cnt, f.fwd));
              end
              pending[line].err = f.err;
              release_request(line);
            end
            `GHA_REQ_WRITE_UNIQUE_FULL, `GHA_REQ_WRITE_UNIQUE_PTL: begin
              if (!pending[line].got_dbid) begin
                tb_error($sformatf("%s got Comp of its WriteUnique of line %h before DBIDResp", name(), line));
              end
              if (f.err != `GHA_ERR_OK) begin
                pending[line].err = f.err;
                error_completions++;
              end
              release_request(line);
            end
            `GHA_REQ_CLEAN_SHARED, `GHA_REQ_CLEAN_INVALID: release_request(line);
            `GHA_REQ_WRITE_BACK: tb_error($sformatf("%s got Comp for its WriteBack of line %h", name(), line));
            default: begin
              // illegal opcodes and DomainExit end with an error Comp
              pending[line].err = f.err;
              release_request(line);
            end
          endcase
        end
        `GHA_RSP_COMP_STALE: begin
          if (!find_pending(f.txn, "CompStale", line)) return;
          if (pending[line].op != `GHA_REQ_WRITE_BACK) begin
            tb_error($sformatf("%s got CompStale for opcode %0d on line %h", name(), pending[line].op, line));
          end
          stale_write_backs++;
          buffers.delete(line);
          release_request(line, 1);
        end
        `GHA_RSP_DBID: begin
          if (!find_pending(f.txn, "DBIDResp", line)) return;
          pending[line].htid = f.htid;
          case (pending[line].op)
            `GHA_REQ_WRITE_BACK: begin
              if (!buffers.exists(line) || buffers[line].answered) begin
                tb_error($sformatf("%s got DBIDResp for line %h after its buffer answered a snoop", name(), line));
              end
              if (buffers.exists(line)) begin
                check_line_data(line, buffers[line].data, $sformatf("%s WrData", name()));
                send_dat_home(`GHA_DAT_WR_DATA, f.htid, buffers[line].data, '1);
              end
              buffers.delete(line);
              release_request(line);
            end
            `GHA_REQ_WRITE_UNIQUE_FULL, `GHA_REQ_WRITE_UNIQUE_PTL: begin
              if (pending[line].got_dbid) tb_error($sformatf("%s got a second DBIDResp for line %h", name(), line));
              pending[line].got_dbid = 1;
              send_dat_home(`GHA_DAT_WR_DATA, f.htid, pending[line].write_data, pending[line].write_strobe);
            end
            default: tb_error($sformatf("%s got DBIDResp for opcode %0d on line %h", name(), pending[line].op, line));
          endcase
        end
        default: tb_error($sformatf("%s got response opcode %0d", name(), f.opcode));
      endcase
    endfunction

    function void receive_dat(flit_t f);
      line_t line;
      bit forwarded;
      forwarded = (f.opcode[1:0] == `GHA_DAT_FWD_DATA);
      if (!forwarded && atomics.exists(int'(f.txn))) begin
        atomic_release(f);
        return;
      end
      if (!forwarded && f.opcode[1:0] == `GHA_DAT_COMP_DATA && stashes.exists(int'(f.txn))) begin
        stash_fill(f);
        return;
      end
      if (!forwarded && f.opcode[1:0] != `GHA_DAT_COMP_DATA) begin
        tb_error($sformatf("%s got data opcode %0d", name(), f.opcode));
        return;
      end
      if (!find_pending(f.txn, forwarded ? "FwdData" : "CompData", line)) return;
      if (pending[line].op != `GHA_REQ_READ_SHARED && pending[line].op != `GHA_REQ_READ_UNIQUE
          && pending[line].op != `GHA_REQ_UPGRADE) begin
        tb_error($sformatf("%s got data for opcode %0d on line %h", name(), pending[line].op, line));
        return;
      end
      // a read's CompData carries OK, or DATA with the beat poisoned (a failed memory read)
      if (!forwarded && (f.err != `GHA_ERR_OK) && !(f.err == `GHA_ERR_DATA && f.poison)) begin
        tb_error($sformatf("%s got CompData beat %0d of line %h with err %0d, poison %0d", name(), f.beat, line,
                           f.err, f.poison));
      end
      if (pending[line].beats[f.beat]) begin
        tb_error($sformatf("%s got beat %0d of line %h twice", name(), f.beat, line));
        return;
      end
      if (!forwarded && pending[line].got_comp && pending[line].fwd) begin
        tb_error($sformatf("%s got CompData for line %h after Comp announced a forward", name(), line));
      end
      pending[line].beats[f.beat] = 1'b1;
      pending[line].data[f.beat*256+:256] = f.data;
      pending[line].grant = f.state;
      pending[line].poison |= f.poison;
      if (!forwarded) begin
        pending[line].htid = f.htid;
        pending[line].ack_cnt = f.ack_cnt;
        pending[line].err = f.err;
        pending[line].needs_data = 1;
        if (pending[line].beats == 2'b11) pending[line].got_comp = 1;
      end
      if (pending[line].beats == 2'b11) try_complete_read(line);
    endfunction

    // A WriteUnique takes its place in the global order when the home
    // sends its Comp, because every copy is gone and memory is written by then.
    function void home_comp_seen(flit_t f);
      line_t line;
      if (!by_txn.exists(int'(f.txn))) return;
      line = by_txn[int'(f.txn)];
      if (!pending.exists(line)) return;
      if (pending[line].op == `GHA_REQ_CLEAN_SHARED || pending[line].op == `GHA_REQ_CLEAN_INVALID) begin
        if (f.err != `GHA_ERR_OK) unchecked[line] = 1'b1;
        return;
      end
      if (pending[line].op != `GHA_REQ_WRITE_UNIQUE_FULL && pending[line].op != `GHA_REQ_WRITE_UNIQUE_PTL) return;
      if (f.err == `GHA_ERR_OK) begin
        if (!(pending[line].stash_valid && stash_write_applied(id, line))) begin
          image_store(line, merge_bytes(image_get(line), pending[line].write_data, pending[line].write_strobe));
        end
      end else begin
        unchecked[line] = 1'b1;
      end
      if (pending[line].stash_valid) stash_write_done(id, line);
    endfunction

    function void receive(flit_t f);
      if (phase == PHASE_OFFLINE) begin
        tb_error($sformatf("%s got a class %0d flit (opcode %0d, txn %0d, htid %0d) while offline", name(), f.cls,
                           f.opcode, f.txn, f.htid));
        return;
      end
      case (f.cls)
        CLS_SNP: receive_snoop(f);
        CLS_RSP: receive_rsp(f);
        CLS_DAT: receive_dat(f);
        default: tb_error($sformatf("%s got a request flit", name()));
      endcase
    endfunction

    // One cycle: answer the snoops whose delay has run out.
    function void step();
      while (stash_queue.size() > 0 && stash_ready[0] <= cycle) begin
        flit_t s;
        s = stash_queue.pop_front();
        void'(stash_ready.pop_front());
        answer_snoop(s);
      end
      while (snoop_queue.size() > 0 && snoop_ready[0] <= cycle) begin
        flit_t s;
        s = snoop_queue.pop_front();
        void'(snoop_ready.pop_front());
        answer_base = snoop_arrived.pop_front();
        answer_snoop(s);
        answer_base = -1;
      end
      while (answer_queue.size() > 0 && answer_ready[0] <= cycle) begin
        out_rsp.push_back(answer_queue.pop_front());
        void'(answer_ready.pop_front());
      end
    endfunction

    // Random traffic over a pool of lines
    function line_t pick_line();
      if (cfg.random_lines) return line_t'({$urandom, $urandom}) & {`GHA_LINE_W{1'b1}};
      return line_t'(cfg.line_base + longint'($urandom % cfg.line_pool));
    endfunction

    function void random_step();
      int roll;
      line_t line;
      if (phase != PHASE_ONLINE || paused) return;
      if (!chance(cfg.traffic_pct)) return;
      roll = $urandom % 100;
      if (roll < cfg.pct_evict) begin
        line_t candidates[$];
        foreach (state[l]) if (!line_busy(l)) candidates.push_back(l);
        if (candidates.size() > 0) void'(evict(candidates[$urandom % candidates.size()], 0));
        return;
      end
      line = pick_line();
      roll -= cfg.pct_evict;
      if (cfg.pct_atomic > 0 && chance(cfg.pct_atomic)) begin
        void'(random_atomic(line));
        return;
      end
      if (cfg.pct_stash > 0 && chance(cfg.pct_stash)) begin
        void'(random_stash(line));
        return;
      end
      if (roll < cfg.pct_io_write) begin
        void'(write_unique(line, chance(50)));
      end else if (roll < cfg.pct_io_write + cfg.pct_clean) begin
        void'(clean(line, chance(50)));
      end else if (chance(cfg.pct_store)) begin
        void'(store(line));
      end else begin
        void'(load(line));
      end
    endfunction

    // A stash to any requester of the build, this one included
    function bit random_stash(line_t line);
      logic [3:0] target;
      target = 4'($urandom % cfg.n_req);
      case ($urandom % 4)
        0: return stash_once(line, 0, target, 1'($urandom));
        1: return stash_once(line, 1, target, 1'($urandom));
        2: return write_unique(line, 1, 1, target);
        default: return write_unique(line, 0, 1, target);
      endcase
    endfunction

    // Atomics

    function bit atomic_on_line(line_t line);
      foreach (atomics[txn]) if (atomics[txn].line == line) return 1;
      return 0;
    endfunction

    // The home serves an atomic whatever this cache holds of the line by
    // then, so neither the state nor a request still pending on the line
    // holds it back here.
    function bit send_atomic(logic [3:0] op, line_t line, logic [5:0] offset, logic [2:0] atop, logic [2:0] size,
                             atomic_value_t value, atomic_value_t swap_value);
      atomic_t a;
      flit_t f;
      logic [`GHA_TXN_W-1:0] txn;
      if (phase != PHASE_ONLINE) return 0;
      if (!alloc_txn(txn)) return 0;

      // The home may write the result to memory before the completion
      // leaves, so the image must hold the line before then.
      void'(image_get(line));
      a = '{default: '0};
      a.op = op;
      a.atop = atop;
      a.size = size;
      a.offset = offset;
      a.line = line;
      a.cache = id;
      a.txn = txn;
      a.operand = atomic_operand_beat(op, size, offset, value, swap_value, a.be);
      a.malformed = atomic_malformed(op, atop, size, offset);
      a.issued = cycle;
      a.arrival = -1;
      a.completed = -1;
      a.done = -1;
      a.log_index = -1;
      atomics[int'(txn)] = a;
      f = '0;
      f.cls = CLS_REQ;
      f.opcode = op;
      f.src = 4'(id);
      f.txn = txn;
      f.qos = 2'($urandom % 4);
      f.addr = {line, offset};
      f.atomic_op = atop;
      f.size = size;
      out_req.push_back(f);
      trace(line, $sformatf("%s sends %s size %0d offset %0d txn %0d", name(), atomic_name(op, atop), size, offset, txn));
      stat_requests++;
      return 1;
    endfunction

    function void atomic_rsp(flit_t f);
      int key;
      flit_t d;
      key = int'(f.txn);
      case (f.opcode[2:0])
        `GHA_RSP_DBID: begin
          if (atomics[key].malformed) begin
            tb_error($sformatf("%s got DBIDResp for its malformed %s txn %0d", name(),
                               atomic_name(atomics[key].op, atomics[key].atop), key));
          end
          if (atomics[key].got_dbid) tb_error($sformatf("%s got a second DBIDResp for its atomic txn %0d", name(), key));
          atomics[key].got_dbid = 1;
          atomics[key].htid = f.htid;
          atomics[key].poisoned = mesh.poison_wrdata[id];
          d = '0;
          d.cls = CLS_DAT;
          d.opcode = {2'b0, `GHA_DAT_WR_DATA};
          d.src = 4'(id);
          d.htid = f.htid;
          d.beat = atomics[key].offset[5];
          d.data = atomics[key].operand;
          d.be = atomics[key].be;
          out_dat.push_back(d);
        end
        `GHA_RSP_COMP: atomic_release(f);
        default: tb_error($sformatf("%s got response opcode %0d for its atomic txn %0d", name(), f.opcode, key));
      endcase
    endfunction

    function void atomic_release(flit_t f);
      int key;
      done_record_t record;
      key = int'(f.txn);
      if (atomics[key].completed < 0) tb_error($sformatf("%s got a completion of atomic txn %0d the home never sent", name(), key));
      if (atomics[key].log_index >= 0) atomic_log[atomics[key].log_index].done = cycle;
      if (keep_done_log) begin
        record = '{default: 0};
        record.cache = id;
        record.op = atomics[key].op;
        record.line = atomics[key].line;
        record.issued = atomics[key].issued;
        record.done = cycle;
        record.had_data = (f.cls == CLS_DAT);
        record.err = f.err;
        record.poison = f.poison;
        record.grant = f.state;
        record.ack_cnt = int'(f.ack_cnt);
        done_log.push_back(record);
      end
      trace(atomics[key].line, $sformatf("%s gets the completion of atomic txn %0d", name(), key));
      atomics.delete(key);
      stat_completions++;
      last_progress = cycle;
    endfunction

    // values at the edges of the ALU more often than at random
    function atomic_value_t random_atomic_value(logic [2:0] size);
      atomic_value_t mask;
      mask = atomic_mask(size);
      case ($urandom % 8)
        0: return '0;
        1: return 1;
        2: return mask;
        3: return mask >> 1;
        4: return (mask >> 1) + 1;
        default: return {$urandom, $urandom, $urandom, $urandom} & mask;
      endcase
    endfunction

    function bit random_atomic(line_t line);
      logic [3:0] op;
      logic [2:0] atop;
      logic [2:0] size;
      logic [5:0] offset;
      atomic_value_t value;
      int bytes;
      if (phase != PHASE_ONLINE || atomic_on_line(line) || buffers.exists(line)) return 0;
      if (pending.num() + atomics.num() >= cfg.miss_queue) return 0;
      if (get_state(line) != `GHA_ST_I && get_state(line) != `GHA_ST_S) return 0;
      if (pending.exists(line) && !(pending[line].op inside {`GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_UPGRADE}))
        return 0;
      op = `GHA_REQ_ATOMIC_STORE + 4'($urandom % 4);
      atop = (op == `GHA_REQ_ATOMIC_STORE || op == `GHA_REQ_ATOMIC_LOAD) ? 3'($urandom % 8) : 3'h0;
      size = 3'($urandom % ((op == `GHA_REQ_ATOMIC_COMPARE) ? 5 : 4));
      bytes = atomic_bytes(size);
      offset = 6'(($urandom % (64 / bytes)) * bytes);
      value = random_atomic_value(size);

      // a compare hits when the line still holds what the image says now
      if (op == `GHA_REQ_ATOMIC_COMPARE && chance(50) && !unchecked.exists(line)) begin
        value = line_field(image_get(line), int'(offset), bytes);
      end
      if (cfg.pct_atomic_malformed > 0 && chance(cfg.pct_atomic_malformed)) begin
        case ($urandom % 3)
          0: size = (op == `GHA_REQ_ATOMIC_COMPARE) ? 3'd5 : 3'd4 + 3'($urandom % 4);
          1: begin
            if (size == 0) size = 1;
            offset = offset | 6'h1;
          end
          default: begin
            if (op == `GHA_REQ_ATOMIC_STORE || op == `GHA_REQ_ATOMIC_LOAD) op = `GHA_REQ_ATOMIC_SWAP;
            atop = 3'(1 + $urandom % 7);
          end
        endcase
      end
      return send_atomic(op, line, offset, atop, size, value, random_atomic_value(size));
    endfunction

    // Domain exit

    function bit exit_live(logic [`GHA_TXN_W-1:0] txn);
      return phase == PHASE_EXIT_SENT && !exit_comp && txn == exit_txn;
    endfunction

    // a DomainExit of this cache waits for txn, sent by an exit or as a raw request
    function bit exit_waits(logic [`GHA_TXN_W-1:0] txn);
      line_t line;
      if (exit_live(txn)) return 1;
      if (!by_txn.exists(int'(txn))) return 0;
      line = by_txn[int'(txn)];
      return pending.exists(line) && pending[line].op == `GHA_REQ_DOMAIN_EXIT;
    endfunction

    // Leave the domain. keep_pct of the S lines stay in the cache for the
    // walk to recall; with early set, DomainExit goes out while reads of
    // lines not yet held are still in flight.
    function void start_exit(int keep_pct, bit early);
      if (phase != PHASE_ONLINE) begin
        tb_error($sformatf("%s asked to exit in phase %s", name(), phase.name()));
        return;
      end
      phase = PHASE_FLUSH;
      exit_keep_pct = keep_pct;
      exit_early = early;
      exit_keep.delete();
      exit_comp = 0;
      exit_err = '0;
      exit_start = cycle;
      exit_sent = -1;
      exit_done = -1;
      note($sformatf("%s starts its exit holding %0d lines", name(), state.num()));
    endfunction

    // Rule 6: every E, M and O line is written back or evicted before
    // DomainExit. An S line is kept, dropped silently or evicted.
    function void flush_for_exit();
      line_t held[$];
      bit ready;
      ready = 1;
      foreach (state[line]) held.push_back(line);
      foreach (held[i]) begin
        line_t line;
        line = held[i];
        if (line_busy(line)) begin
          ready = 0;
          continue;
        end
        if (state[line] == `GHA_ST_S) begin
          if (!exit_keep.exists(line)) exit_keep[line] = chance(exit_keep_pct);
          if (!exit_keep[line] && !evict(line, 0)) ready = 0;
        end else if (!evict(line, 1)) begin
          ready = 0;
        end
      end
      foreach (pending[line]) begin
        if (pending[line].op == `GHA_REQ_UPGRADE) ready = 0;
        if (!exit_early && pending[line].needs_data) ready = 0;
      end
      // rule 9: a pulled stash completes and its line leaves again first
      if (stashes.num() > 0) ready = 0;
      if (ready) send_exit();
    endfunction

    function void send_exit();
      flit_t f;
      logic [`GHA_TXN_W-1:0] txn;
      if (!alloc_txn(txn)) return;
      exit_txn = txn;
      by_txn[int'(txn)] = EXIT_LINE_BASE + line_t'(id);
      f = '0;
      f.cls = CLS_REQ;
      f.opcode = `GHA_REQ_DOMAIN_EXIT;
      f.src = 4'(id);
      f.txn = txn;
      f.qos = 2'($urandom % 4);
      f.addr = {EXIT_LINE_BASE + line_t'(id), 6'h0};
      out_req.push_back(f);
      lines_at_exit = state.num();
      phase = PHASE_EXIT_SENT;
      exit_sent = cycle;
      stat_requests++;
      note($sformatf("%s sends DomainExit txn %0d holding %0d S lines, %0d reads in flight", name(), txn,
                     lines_at_exit, pending_reads));
    endfunction

    function void exit_completion(flit_t f);
      exit_comp = 1;
      exit_err = f.err;
      by_txn.delete(int'(exit_txn));
      stat_completions++;
      last_progress = cycle;
      note($sformatf("%s gets Comp of its DomainExit", name()));
      if (f.err != `GHA_ERR_OK) begin
        // a refused exit leaves the requester online
        tb_error($sformatf("%s: DomainExit answered with err %0d", name(), f.err));
        phase = PHASE_ONLINE;
      end
    endfunction

    // Both the Comp and the fall of dom_ack are in: the cache must be empty
    // and nothing of it may be left in the mesh.
    function void leave_domain();
      line_t held[$];
      foreach (state[line]) held.push_back(line);
      foreach (held[i]) begin
        tb_error($sformatf("%s still holds line %h in %s after its exit completed", name(), held[i],
                           state_name(state[held[i]])));
        set_state(held[i], `GHA_ST_I);
      end
      foreach (buffers[line]) tb_error($sformatf("%s still has an eviction buffer of line %h after its exit", name(), line));
      foreach (atomics[txn]) begin
        tb_error($sformatf("%s still waits for its %s txn %0d on line %h after its exit", name(),
                           atomic_name(atomics[txn].op, atomics[txn].atop), txn, atomics[txn].line));
      end
      atomics.delete();
      foreach (pending[line]) begin
        tb_error($sformatf("%s still waits for opcode %0d on line %h after its exit", name(), pending[line].op, line));
      end
      foreach (stashes[txn]) begin
        tb_error($sformatf("%s still waits for its stash of line %h (txn %0d) after its exit", name(), stashes[txn].line,
                           txn));
      end
      stashes.delete();
      if (snoop_queue.size() + stash_queue.size() > 0) begin
        tb_error($sformatf("%s has %0d snoops unanswered after its exit", name(), snoop_queue.size() + stash_queue.size()));
      end
      if (!mesh.requester_quiet(id)) tb_error($sformatf("%s has flits in the mesh after its exit completed", name()));
      buffers.delete();
      pending.delete();
      cfg.online_mask[id] = 1'b0;
      mesh.req_credits[id] = 0;
      phase = PHASE_OFFLINE;
      exit_done = cycle;
      exit_count++;
      note($sformatf("%s is offline, exit took %0d cycles from DomainExit", name(), exit_done - exit_sent));
    endfunction

    // Come back with an empty cache.
    function void enter();
      if (phase != PHASE_OFFLINE) begin
        tb_error($sformatf("%s asked to enter in phase %s", name(), phase.name()));
        return;
      end
      exit_keep.delete();
      phase = PHASE_ENTERING;
      cfg.online_mask[id] = 1'b1;
    endfunction

    function void exit_step();
      case (phase)
        PHASE_FLUSH: flush_for_exit();
        // An atomic sends no CompAck, so its completion may still be in
        // the mesh when the exit's Comp arrives. The cache leaves once it has it.
        PHASE_EXIT_SENT: if (exit_comp && dom_ack_pins[id] !== 1'b1 && atomics.num() == 0) leave_domain();
        PHASE_ENTERING: if (dom_ack_pins[id] === 1'b1) phase = PHASE_ONLINE;
        default: ;
      endcase
      if ((phase == PHASE_FLUSH || phase == PHASE_EXIT_SENT) && cycle - exit_start == longint'(exit_limit)) begin
        tb_error($sformatf("%s: exit not complete %0d cycles after it started", name(), exit_limit));
        dump();
      end
    endfunction

    function void dump();
      foreach (pending[line]) begin
        $display("  %s: opcode %0d line %h txn %0d issued %0d comp %0d fwd %0d beats %b acks %0d/%0d htid %0d",
                 name(), pending[line].op, line, pending[line].txn, pending[line].issued, pending[line].got_comp,
                 pending[line].fwd, pending[line].beats, pending[line].acks, pending[line].ack_cnt,
                 pending[line].htid);
      end
      foreach (atomics[txn]) begin
        $display("  %s: %s line %h offset %0d txn %0d issued %0d dbid %0d htid %0d", name(),
                 atomic_name(atomics[txn].op, atomics[txn].atop), atomics[txn].line, atomics[txn].offset, txn,
                 atomics[txn].issued, atomics[txn].got_dbid, atomics[txn].htid);
      end
      foreach (stashes[txn]) begin
        $display("  %s: stash of line %h txn %0d htid %0d pulled %0d beats %b", name(), stashes[txn].line, txn,
                 stashes[txn].htid, stashes[txn].pulled, stashes[txn].beats);
      end
      if (snoop_queue.size() > 0) $display("  %s: %0d snoops waiting", name(), snoop_queue.size());
      if (stash_queue.size() > 0) $display("  %s: %0d stash snoops waiting", name(), stash_queue.size());
      if (phase != PHASE_ONLINE) begin
        $display("  %s: %s, DomainExit txn %0d sent %0d, Comp %0d", name(), phase.name(), exit_txn, exit_sent, exit_comp);
      end
    endfunction

  endclass
